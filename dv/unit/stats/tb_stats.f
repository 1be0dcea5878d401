rtl/gtm_pkg.sv
rtl/lib/gtm_fifo.sv
rtl/lib/gtm_ram_1r1w.sv
rtl/gtm_stats_rmw.sv
rtl/gtm_stats.sv
dv/unit/stats/tb_stats.sv
