// Peeks and pops into the queue manager against the peek before and the flush
module gtm_queue_pops
  import gtm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_peek_valid,
    input qid_t i_peek_qid,
    input logic i_slot_peek,
    input qid_t i_last_peek_qid,
    input logic i_pop_valid,
    input qid_t i_pop_qid,
    input logic i_frozen_valid,
    input qid_t i_frozen_qid,
    input logic i_flush_peek
);

  // Peek of the cycle before, the scheduler's or the flush's own
  logic last_peek_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_peek_r <= 1'b0;
    end else begin
      last_peek_r <= i_slot_peek;
    end
  end

  a_peek_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_peek_valid && last_peek_r && !(i_frozen_valid && i_peek_qid == i_frozen_qid)
      |-> i_peek_qid != i_last_peek_qid);

  a_no_pop_of_frozen_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop_valid |-> !(i_frozen_valid && i_pop_qid == i_frozen_qid) && !i_flush_peek);

  a_pop_after_peek :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop_valid |-> last_peek_r && i_pop_qid == i_last_peek_qid);

endmodule
