-f rtl/gtm_lite.f
+incdir+dv/tb
dv/tb/tb.sv
