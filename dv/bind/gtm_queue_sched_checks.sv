// Checks across the blocks of the queue stage, bound into gtm_queue_sched
module gtm_queue_sched_checks
  import gtm_pkg::*;
#(
    parameter  int NUM_QUEUES = 4096,
    parameter  int NEXT_W     = 5,
    localparam int QADDR_W    = $clog2(NUM_QUEUES),
    localparam int COUNT_W    = $clog2(NUM_QUEUES + 1)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input qid_t                  i_head         [NUM_NODES],
    input qid_t                  i_tail         [NUM_NODES],
    input logic [   COUNT_W-1:0] i_count        [NUM_NODES],
    input logic [    NEXT_W-1:0] i_hold_left    [NUM_NODES],
    input logic                  i_visit,
    input node_t                 i_visit_node,
    input logic                  i_front_hold_nxt,
    input node_t                 i_front_node_nxt,
    input logic                  i_ret_front,
    input node_t                 i_ret_node,
    input logic [ NUM_NODES-1:0] i_backlog,
    input logic [NUM_QUEUES-1:0] i_member,
    input logic                  i_upd_valid,
    input qid_t                  i_upd_qid,
    input logic [NUM_QUEUES-1:0] i_live,
    input logic [ QUANTUM_W-1:0] i_quantum
);

  // The node of a queue on its way to the front is kept out of the picks for
  // one cycle after the activation stage decides it.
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

  int                   member_total;
  logic [NUM_NODES-1:0] member_nodes;
  logic [NUM_NODES-1:0] held_nodes;

  always_comb begin
    member_total = 0;
    for (int node = 0; node < NUM_NODES; node++) begin
      member_total += int'(i_count[node]);
      member_nodes[node] = i_count[node] != '0;
      held_nodes[node] = i_hold_left[node] != '0;
    end
  end

  a_backlog_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_backlog == (member_nodes & ~(NUM_NODES'(i_visit) << i_visit_node)
      & ~(NUM_NODES'(front_hold_r) << front_node_r) & ~held_nodes));

  a_members_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) member_total == $countones(i_member));

  for (genvar node = 0; node < NUM_NODES; node++) begin : g_ends
    a_ends_are_members :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_count[node] != '0 |-> i_member[QADDR_W'(i_head[node])]
        && i_member[QADDR_W'(i_tail[node])]);
  end

  a_served_queue_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> i_live[QADDR_W'(i_upd_qid)] && i_quantum != '0);

endmodule

bind gtm_queue_sched gtm_queue_sched_checks #(
    .NUM_QUEUES(NUM_QUEUES),
    .NEXT_W    (NEXT_W)
) u_stage_checks (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_head          (u_loop.head_r),
    .i_tail          (u_loop.tail_r),
    .i_count         (u_loop.count_r),
    .i_hold_left     (u_loop.hold_left_r),
    .i_visit         (u_loop.upd_visit_r),
    .i_visit_node    (u_loop.upd_node_r),
    .i_front_hold_nxt(front_hold_nxt),
    .i_front_node_nxt(front_node_nxt),
    .i_ret_front     (u_act.ret_front),
    .i_ret_node      (u_act.ret_r.node),
    .i_backlog       (o_backlog),
    .i_member        (u_away.append_tog_r ^ u_away.leave_tog_r),
    .i_upd_valid     (u_loop.upd_valid_r),
    .i_upd_qid       (upd_qid),
    .i_live          (u_setting.live_r),
    .i_quantum       (quantum)
);
