-f rtl/gtm.f
+incdir+dv/tb
dv/bind/gtm_queue_members.sv
dv/tb/tb.sv
