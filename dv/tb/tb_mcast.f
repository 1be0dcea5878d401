-f rtl/gtm_reduced.f
dv/tb/tb_mcast.sv
