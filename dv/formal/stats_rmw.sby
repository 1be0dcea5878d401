[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS gtm_pkg.sv gtm_fifo.sv gtm_ram_1r1w.sv gtm_stats_rmw.sv stats_rmw.sv --top stats_rmw_formal
prep -top stats_rmw_formal

[files]
rtl/gtm_pkg.sv
rtl/lib/gtm_fifo.sv
rtl/lib/gtm_ram_1r1w.sv
rtl/gtm_stats_rmw.sv
dv/formal/stats_rmw.sv
