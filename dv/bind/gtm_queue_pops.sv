// Pops into the queue manager against its peek and its flush
module gtm_queue_pops
  import gtm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pop_valid,
    input qid_t i_pop_qid,
    input logic i_frozen_valid,
    input qid_t i_frozen_qid,
    input logic i_flush_peek,
    input logic i_peek_valid,
    input qid_t i_peek_qid
);

  a_no_pop_of_frozen_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop_valid |-> !(i_frozen_valid && i_pop_qid == i_frozen_qid) && !i_flush_peek);

  a_pop_after_peek :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop_valid |-> i_peek_valid && i_pop_qid == i_peek_qid);

endmodule
