rtl/gtm_pkg.sv
rtl/gtm_egress_pkg.sv
rtl/lib/gtm_ram_1r1w.sv
rtl/lib/gtm_rr_arb.sv
rtl/gtm_egress_gate.sv
rtl/gtm_egress_fetch.sv
rtl/gtm_egress_beats.sv
rtl/gtm_egress_mark.sv
rtl/gtm_egress.sv
dv/unit/egress/tb_egress.sv
