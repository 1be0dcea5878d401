rtl/gtm_pkg.sv
rtl/lib/gtm_fifo.sv
rtl/lib/gtm_ram_1r1w.sv
rtl/gtm_shaper_wheel.sv
dv/unit/wheel/tb_wheel.sv
