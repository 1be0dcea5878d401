rtl/gtm_pkg.sv
rtl/lib/gtm_fifo.sv
rtl/lib/gtm_ram_1r1w.sv
rtl/gtm_cell_refs.sv
dv/unit/cell_refs/tb_cell_refs.sv
