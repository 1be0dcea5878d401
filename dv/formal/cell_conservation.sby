[options]
mode bmc
depth 13

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS gtm_pkg.sv gtm_fifo.sv gtm_ram_1r1w.sv gtm_ram_sp.sv gtm_cell_free_fifo.sv gtm_cell_refs.sv gtm_cell_buffer.sv cell_conservation.sv --top cell_conservation_formal
prep -top cell_conservation_formal
memory_map
opt -fast

[files]
rtl/gtm_pkg.sv
rtl/lib/gtm_fifo.sv
rtl/lib/gtm_ram_1r1w.sv
rtl/lib/gtm_ram_sp.sv
rtl/gtm_cell_free_fifo.sv
rtl/gtm_cell_refs.sv
rtl/gtm_cell_buffer.sv
dv/formal/cell_conservation.sv
