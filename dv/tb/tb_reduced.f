-f rtl/gtm_reduced.f
+incdir+dv/tb
dv/tb/tb.sv
