[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS gtm_pkg.sv gtm_fifo.sv gtm_ram_1r1w.sv gtm_cell_refs.sv cell_refs.sv --top cell_refs_formal
prep -top cell_refs_formal

[files]
rtl/gtm_pkg.sv
rtl/lib/gtm_fifo.sv
rtl/lib/gtm_ram_1r1w.sv
rtl/gtm_cell_refs.sv
dv/formal/cell_refs.sv
