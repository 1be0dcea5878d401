rtl/gtm_pkg.sv
rtl/lib/gtm_fifo.sv
rtl/lib/gtm_ram_1r1w.sv
rtl/lib/gtm_ram_sp.sv
rtl/gtm_cell_free_fifo.sv
rtl/gtm_cell_buffer.sv
rtl/gtm_cell_refs.sv
dv/unit/cell_buffer/tb_cell_buffer.sv
