rtl/gtm_pkg.sv
rtl/gtm_pfc.sv
dv/unit/pfc/tb_pfc.sv
