[tasks]
walk
lazy
empty

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
walk: read_slang -D SYNTHESIS gtm_pkg.sv gtm_fifo.sv gtm_ram_1r1w.sv gtm_cell_free_fifo.sv free_fifo.sv --top free_fifo_formal
lazy: read_slang -D SYNTHESIS -G LAZY_FILL=1 gtm_pkg.sv gtm_fifo.sv gtm_ram_1r1w.sv gtm_cell_free_fifo.sv free_fifo.sv --top free_fifo_formal
empty: read_slang -D SYNTHESIS -G START_EMPTY=1 gtm_pkg.sv gtm_fifo.sv gtm_ram_1r1w.sv gtm_cell_free_fifo.sv free_fifo.sv --top free_fifo_formal
prep -top free_fifo_formal
memory_map
opt -fast

[files]
rtl/gtm_pkg.sv
rtl/lib/gtm_fifo.sv
rtl/lib/gtm_ram_1r1w.sv
rtl/gtm_cell_free_fifo.sv
dv/formal/free_fifo.sv
