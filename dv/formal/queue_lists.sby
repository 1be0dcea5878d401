[tasks]
lists
wide
barriers

[options]
lists: mode prove
lists: depth 4
wide: mode prove
wide: depth 4
barriers: mode bmc
barriers: depth 17

[engines]
smtbmc bitwuzla

[script]
lists: read_slang -D SYNTHESIS -G NUM_QUEUES=2 -G NUM_DESCS=4 -G BARRIERS=0 -G INDUCTION=1 gtm_pkg.sv gtm_fifo.sv gtm_ram_1r1w.sv gtm_cell_free_fifo.sv gtm_queue_flush.sv gtm_queue_manager.sv queue_lists.sv --top queue_lists_formal
wide: read_slang -D SYNTHESIS -G NUM_QUEUES=4 -G NUM_DESCS=8 -G BARRIERS=0 -G INDUCTION=1 gtm_pkg.sv gtm_fifo.sv gtm_ram_1r1w.sv gtm_cell_free_fifo.sv gtm_queue_flush.sv gtm_queue_manager.sv queue_lists.sv --top queue_lists_formal
barriers: read_slang -D SYNTHESIS -G NUM_QUEUES=2 -G NUM_DESCS=4 gtm_pkg.sv gtm_fifo.sv gtm_ram_1r1w.sv gtm_cell_free_fifo.sv gtm_queue_flush.sv gtm_queue_manager.sv queue_lists.sv --top queue_lists_formal
prep -top queue_lists_formal
memory_map
opt -fast

[files]
rtl/gtm_pkg.sv
rtl/lib/gtm_fifo.sv
rtl/lib/gtm_ram_1r1w.sv
rtl/gtm_cell_free_fifo.sv
rtl/gtm_queue_flush.sv
rtl/gtm_queue_manager.sv
dv/formal/queue_lists.sv
