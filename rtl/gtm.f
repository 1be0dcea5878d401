rtl/gtm_pkg.sv
rtl/gtm_egress_pkg.sv
rtl/gtm_ingress_pkg.sv
rtl/lib/gtm_fifo.sv
rtl/lib/gtm_ram_1r1w.sv
rtl/lib/gtm_ram_sp.sv
rtl/lib/gtm_rr_arb.sv
rtl/lib/gtm_mul_pipe.sv
rtl/gtm_wred.sv
rtl/gtm_admission_queues.sv
rtl/gtm_admission_counts.sv
rtl/gtm_admission_margins.sv
rtl/gtm_admission.sv
rtl/gtm_cell_buffer.sv
rtl/gtm_cell_refs.sv
rtl/gtm_cell_free_fifo.sv
rtl/gtm_class_port_sched.sv
rtl/gtm_cmd.sv
rtl/gtm_csr_regs.sv
rtl/gtm_csr.sv
rtl/gtm_egress_mark.sv
rtl/gtm_egress.sv
rtl/gtm_pfc.sv
rtl/gtm_egress_beats.sv
rtl/gtm_egress_fetch.sv
rtl/gtm_egress_gate.sv
rtl/gtm_ingress_rx.sv
rtl/gtm_ingress_verdict.sv
rtl/gtm_ingress.sv
rtl/gtm_mcast.sv
rtl/gtm_queue_flush.sv
rtl/gtm_queue_manager.sv
rtl/gtm_queue_shaper_wait.sv
rtl/gtm_queue_shaper_refill.sv
rtl/gtm_queue_shaper_open.sv
rtl/gtm_queue_shaper_look.sv
rtl/gtm_queue_shaper_bucket.sv
rtl/gtm_queue_shaper.sv
rtl/gtm_queue_sched_setting.sv
rtl/gtm_queue_sched_loop.sv
rtl/gtm_queue_sched_act.sv
rtl/gtm_queue_sched_visit.sv
rtl/gtm_queue_sched_away.sv
rtl/gtm_queue_sched.sv
rtl/gtm_stats_rmw.sv
rtl/gtm_stats.sv
rtl/gtm_sched.sv
rtl/gtm_shaper_wheel.sv
rtl/gtm_shaper_refill.sv
rtl/gtm_shaper_open.sv
rtl/gtm_shaper_nodes.sv
rtl/gtm_shaper_lane.sv
rtl/gtm_shaper.sv
rtl/gtm_top.sv
