rtl/gtm_pkg.sv
rtl/lib/gtm_ram_1r1w.sv
rtl/lib/gtm_fifo.sv
rtl/gtm_cell_free_fifo.sv
rtl/gtm_queue_flush.sv
rtl/gtm_queue_manager.sv
dv/unit/queue_manager/tb_queue_manager.sv
dv/bind/gtm_queue_pops.sv
