[tasks]
lists
rotate
service

[options]
mode bmc
lists: depth 16
rotate: depth 20
service: depth 26

[engines]
lists: smtbmc yices
rotate: smtbmc yices
service: smtbmc bitwuzla

[script]
lists: read_slang -D SYNTHESIS gtm_pkg.sv gtm_fifo.sv gtm_ram_1r1w.sv gtm_ram_sp.sv gtm_rr_arb.sv gtm_mul_pipe.sv gtm_class_port_sched.sv gtm_queue_sched_setting.sv gtm_queue_sched_loop.sv gtm_queue_sched_act.sv gtm_queue_sched_visit.sv gtm_queue_sched_away.sv gtm_queue_sched.sv gtm_queue_shaper_wait.sv gtm_queue_shaper_refill.sv gtm_queue_shaper_open.sv gtm_queue_shaper_look.sv gtm_queue_shaper_bucket.sv gtm_queue_shaper.sv gtm_shaper_wheel.sv gtm_sched.sv sched_lists.sv --top sched_lists_formal
rotate: read_slang -D SYNTHESIS -G NUM_QUEUES=2 -G USED_PORTS=1 -G USED_CLASSES=1 gtm_pkg.sv gtm_fifo.sv gtm_ram_1r1w.sv gtm_ram_sp.sv gtm_rr_arb.sv gtm_mul_pipe.sv gtm_class_port_sched.sv gtm_queue_sched_setting.sv gtm_queue_sched_loop.sv gtm_queue_sched_act.sv gtm_queue_sched_visit.sv gtm_queue_sched_away.sv gtm_queue_sched.sv gtm_queue_shaper_wait.sv gtm_queue_shaper_refill.sv gtm_queue_shaper_open.sv gtm_queue_shaper_look.sv gtm_queue_shaper_bucket.sv gtm_queue_shaper.sv gtm_shaper_wheel.sv gtm_sched.sv sched_lists.sv --top sched_lists_formal
service: read_slang -D SYNTHESIS -G SERVICE=1 -G NUM_QUEUES=2 -G USED_PORTS=1 -G USED_CLASSES=1 -G SERVICE_BOUND=6 gtm_pkg.sv gtm_fifo.sv gtm_ram_1r1w.sv gtm_ram_sp.sv gtm_rr_arb.sv gtm_mul_pipe.sv gtm_class_port_sched.sv gtm_queue_sched_setting.sv gtm_queue_sched_loop.sv gtm_queue_sched_act.sv gtm_queue_sched_visit.sv gtm_queue_sched_away.sv gtm_queue_sched.sv gtm_queue_shaper_wait.sv gtm_queue_shaper_refill.sv gtm_queue_shaper_open.sv gtm_queue_shaper_look.sv gtm_queue_shaper_bucket.sv gtm_queue_shaper.sv gtm_shaper_wheel.sv gtm_sched.sv sched_lists.sv --top sched_lists_formal
prep -top sched_lists_formal
memory_map
opt -fast

[files]
rtl/gtm_pkg.sv
rtl/lib/gtm_fifo.sv
rtl/lib/gtm_ram_1r1w.sv
rtl/lib/gtm_ram_sp.sv
rtl/lib/gtm_rr_arb.sv
rtl/lib/gtm_mul_pipe.sv
rtl/gtm_class_port_sched.sv
rtl/gtm_queue_sched_setting.sv
rtl/gtm_queue_sched_loop.sv
rtl/gtm_queue_sched_act.sv
rtl/gtm_queue_sched_visit.sv
rtl/gtm_queue_sched_away.sv
rtl/gtm_queue_sched.sv
rtl/gtm_queue_shaper_wait.sv
rtl/gtm_queue_shaper_refill.sv
rtl/gtm_queue_shaper_open.sv
rtl/gtm_queue_shaper_look.sv
rtl/gtm_queue_shaper_bucket.sv
rtl/gtm_queue_shaper.sv
rtl/gtm_shaper_wheel.sv
rtl/gtm_sched.sv
dv/formal/sched_lists.sv
