rtl/gtm_pkg.sv
rtl/lib/gtm_ram_1r1w.sv
rtl/lib/gtm_rr_arb.sv
rtl/lib/gtm_mul_pipe.sv
rtl/gtm_shaper_refill.sv
rtl/gtm_shaper_open.sv
rtl/gtm_shaper_nodes.sv
rtl/gtm_shaper_lane.sv
rtl/gtm_shaper.sv
dv/unit/shaper/tb_shaper.sv
