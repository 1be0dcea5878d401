rtl/gtm_pkg.sv
rtl/gtm_top.sv
