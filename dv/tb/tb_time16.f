-f rtl/gtm.f
-GTIME_W=16
+incdir+dv/tb
dv/bind/gtm_queue_members.sv
dv/tb/tb.sv
