// Front hold check of the activation path, bound into gtm_queue_sched_act
module gtm_queue_sched_act_checks
  import gtm_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_front_hold_nxt,
    input node_t i_front_node_nxt,
    input logic  i_ret_front,
    input node_t i_ret_node
);

  // Registered front hold
  logic  front_hold_r;
  node_t front_node_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_hold_r <= 1'b0;
      front_node_r <= '0;
    end else begin
      front_hold_r <= i_front_hold_nxt;
      front_node_r <= i_front_node_nxt;
    end
  end

  // The front hold names the node of the return waiting to go to its front
  a_front_hold_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ret_front |-> front_hold_r && front_node_r == i_ret_node);

endmodule

bind gtm_queue_sched_act gtm_queue_sched_act_checks u_front_checks (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_front_hold_nxt(front_hold_nxt),
    .i_front_node_nxt(front_node_nxt),
    .i_ret_front     (ret_front),
    .i_ret_node      (ret_r.node)
);
