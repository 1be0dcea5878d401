-f rtl/gtm.f
-GTIME_W=16
+incdir+dv/tb
dv/tb/tb.sv
