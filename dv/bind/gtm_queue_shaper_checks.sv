// Checks across the look-up and the bucket pipeline, bound into gtm_queue_shaper
module gtm_queue_shaper_checks #(
    parameter  int NUM_QUEUES = 4096,
    localparam int QADDR_W    = $clog2(NUM_QUEUES)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_look_hit,
    input logic               i_hot_issue,
    input logic               i_elapsed_is_age,
    input logic               i_full_at_burst,
    input logic               i_from_open,
    input logic               i_own_bypass,
    input logic               i_y_valid,
    input logic               i_y_hot,
    input logic [QADDR_W-1:0] i_y_qaddr,
    input logic [QADDR_W-1:0] i_issue_qaddr
);

  // A hot charge refers to the latest operation, whose result is in reach,
  // to a full record or to the level at a recent open cycle
  a_hot_elapsed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hot_issue |-> i_elapsed_is_age || !i_look_hit && (i_full_at_burst || i_from_open));

  // The look-up takes a result of the same cycle only from the queue's own
  // hot operation
  a_hot_bypass_is_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_own_bypass |-> i_y_valid && i_y_hot && i_y_qaddr == i_issue_qaddr);

endmodule

bind gtm_queue_shaper gtm_queue_shaper_checks #(
    .NUM_QUEUES(NUM_QUEUES)
) u_shaper_checks (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_look_hit      (u_look.look_hit_r),
    .i_hot_issue     (u_bucket.issue.valid && u_bucket.issue.hot),
    .i_elapsed_is_age(u_bucket.issue_elapsed == TIME_W'(look_age)),
    .i_full_at_burst (u_bucket.record_rdata.full
        && u_bucket.base.level == {u_bucket.issue_params.burst, RATE_FRAC_W'(0)}),
    .i_from_open     (u_bucket.i_look_age == '0 && u_bucket.reopen_hot),
    .i_own_bypass    (u_look.look_valid_r && u_look.look_hit_r && u_look.look_hist_hot_r
        && u_look.look_age_r == u_look.look_y_age),
    .i_y_valid       (y_valid),
    .i_y_hot         (y_hot),
    .i_y_qaddr       (y_qaddr),
    .i_issue_qaddr   (issue_qaddr)
);
