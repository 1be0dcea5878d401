// Peek and pop checks of the queue manager, bound into gtm_top
bind gtm_top gtm_queue_pops u_pops_check (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_peek_valid   (peek_valid),
    .i_peek_qid     (peek_qid),
    .i_slot_peek    (u_queue_manager.peek_valid),
    .i_last_peek_qid(u_queue_manager.peek_qid_r),
    .i_pop_valid    (pop_valid),
    .i_pop_qid      (u_sched.o_pop_qid),
    .i_frozen_valid (frozen_valid),
    .i_frozen_qid   (frozen_qid),
    .i_flush_peek   (u_queue_manager.u_flush.flush_peek_r)
);
