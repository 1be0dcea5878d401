-f rtl/gtm.f
+incdir+dv/tb
dv/tb/tb.sv
