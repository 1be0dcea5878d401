// Class list checks of the queue stage, bound into gtm_queue_sched
module gtm_queue_sched_lists
  import gtm_pkg::*;
#(
    parameter  int NUM_QUEUES = 4096,
    localparam int QADDR_W    = $clog2(NUM_QUEUES),
    localparam int COUNT_W    = $clog2(NUM_QUEUES + 1)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_init_busy,
    input qid_t                  i_head         [NUM_NODES],
    input qid_t                  i_tail         [NUM_NODES],
    input logic [   COUNT_W-1:0] i_count        [NUM_NODES],
    input logic [NUM_QUEUES-1:0] i_member,
    input logic [NUM_QUEUES-1:0] i_away,
    input logic [NUM_QUEUES-1:0] i_wheel,
    input qid_t                  i_link         [NUM_QUEUES],
    input logic                  i_rotate_valid,
    input logic [   QADDR_W-1:0] i_rotate_addr,
    input qid_t                  i_rotate_data
);

  // One node a cycle, walked from its head with the registered rotation's
  // link applied. Every queue on the walk must be a member that is neither in
  // flight nor in the wheel, none may repeat, and the walk of count entries
  // must end at the tail. With the members counted by the queue stage, every
  // member is then on exactly one list.
  int   node;
  int   stamp;
  int   seen   [NUM_QUEUES];
  logic walk_ok;
  qid_t walk;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      node  = 0;
      stamp = 1;
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        seen[queue] = 0;
      end
    end else if (!i_init_busy) begin
      walk_ok = 1'b1;
      walk = i_head[node];
      for (int step = 0; step < int'(i_count[node]); step++) begin
        if (int'(walk) >= NUM_QUEUES || seen[QADDR_W'(walk)] == stamp) begin
          walk_ok = 1'b0;
          break;
        end
        seen[QADDR_W'(walk)] = stamp;
        walk_ok = walk_ok && i_member[QADDR_W'(walk)] && !i_away[QADDR_W'(walk)];
        if (step == int'(i_count[node]) - 1) begin
          walk_ok = walk_ok && walk == i_tail[node];
        end
        walk = i_rotate_valid && i_rotate_addr == QADDR_W'(walk) ? i_rotate_data
            : i_link[QADDR_W'(walk)];
      end
      a_list_walk : assert (walk_ok)
      else $error("class list of node %0d is broken", node);
      node  = node == NUM_NODES - 1 ? 0 : node + 1;
      stamp = stamp + 1;
    end
  end

  a_wheel_not_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wheel & i_member) == '0);

endmodule

bind gtm_queue_sched gtm_queue_sched_lists #(
    .NUM_QUEUES(NUM_QUEUES)
) u_lists_checks (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_init_busy   (init_busy_r),
    .i_head        (u_loop.head_r),
    .i_tail        (u_loop.tail_r),
    .i_count       (u_loop.count_r),
    .i_member      (u_away.append_tog_r ^ u_away.leave_tog_r),
    .i_away        (u_away.away_r),
    .i_wheel       (u_away.wheel_r),
    .i_link        (u_loop.u_link_ram.g_array.mem_r),
    .i_rotate_valid(u_loop.rotate_wr_r.valid),
    .i_rotate_addr (u_loop.rotate_wr_r.addr),
    .i_rotate_data (u_loop.rotate_wr_r.data)
);
