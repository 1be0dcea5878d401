// Release and range checks of the shared-buffer counts, bound into gtm_admission
module gtm_admission_releases
  import gtm_pkg::*;
#(
    parameter  int NUM_CELLS = 16384,
    localparam int PAIR_W    = PORT_W + PRIO_W,
    localparam int NUM_PAIRS = 2 ** PAIR_W
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_rel_shared,
    input logic      [PAIR_W-1:0] i_rel_pair,
    input logic      [POOL_W-1:0] i_rel_pool,
    input logic      [POOL_W-1:0] i_w_pool,
    input logic                   i_same_pair,
    input cell_cnt_t              i_share        [NUM_PAIRS],
    input cell_cnt_t              i_head         [NUM_PAIRS],
    input cell_cnt_t              i_pool         [NUM_POOLS],
    input cell_cnt_t              i_total,
    input cell_cnt_t              i_desc,
    input cell_cnt_t              i_w_share_add,
    input cell_cnt_t              i_w_head_add,
    input cell_cnt_t              i_rel_share_sub,
    input cell_cnt_t              i_rel_head_sub
);

  // Counts never go negative
  a_share_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel_shared |->
      int'(i_share[i_rel_pair]) + (i_same_pair ? int'(i_w_share_add) : 0)
      >= int'(i_rel_share_sub));

  a_head_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel_shared |->
      int'(i_head[i_rel_pair]) + (i_same_pair ? int'(i_w_head_add) : 0)
      >= int'(i_rel_head_sub));

  a_pool_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel_shared |->
      int'(i_pool[i_rel_pool]) + (i_w_pool == i_rel_pool ? int'(i_w_share_add) : 0)
      >= int'(i_rel_share_sub));

  // Totals
  a_total_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_total) <= NUM_CELLS);

  a_desc_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_desc) <= NUM_CELLS);

endmodule

bind gtm_admission gtm_admission_releases #(
    .NUM_CELLS(NUM_CELLS)
) u_releases_check (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_rel_shared   (rel_shared),
    .i_rel_pair     (u_counts.rel_pair),
    .i_rel_pool     (u_counts.rel_pool_r),
    .i_w_pool       (u_counts.w_pool_r),
    .i_same_pair    (u_counts.same_pair),
    .i_share        (u_counts.share_r),
    .i_head         (u_counts.head_r),
    .i_pool         (u_counts.pool_r),
    .i_total        (u_counts.total_r),
    .i_desc         (u_counts.desc_r),
    .i_w_share_add  (u_counts.w_share_add),
    .i_w_head_add   (u_counts.w_head_add),
    .i_rel_share_sub(u_counts.rel_share_sub),
    .i_rel_head_sub (u_counts.rel_head_sub)
);
