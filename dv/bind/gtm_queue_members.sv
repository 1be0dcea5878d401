// Check that every queue holding packets is scheduled, bound into gtm_top
module gtm_queue_members
  import gtm_pkg::*;
#(
    parameter  int NUM_QUEUES = 4096,
    localparam int QADDR_W    = $clog2(NUM_QUEUES)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_init_busy,
    input logic [DESC_CNT_W-1:0] i_enq_count[NUM_QUEUES],
    input logic [DESC_CNT_W-1:0] i_deq_count[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] i_listed,
    input logic [NUM_QUEUES-1:0] i_away,
    input logic                  i_append,
    input qid_t                  i_append_qid
);

  // A queue with packets is in a class list, in flight or in the wheel, or on
  // its way to a list through the activation path and its FIFOs. The queues
  // are walked one per cycle, and a queue found with packets outside all
  // three is struck. It fails when it is found so again a whole walk later,
  // unless it was appended or popped in between. A queue that keeps emptying
  // and coming back can be on its way at both visits, each time with another
  // activation, while a lost queue is neither appended nor popped. The counts
  // are read from the queue manager's memories, which trail its pipeline by a
  // few cycles.
  logic [QADDR_W-1:0]    walk_r;
  logic [NUM_QUEUES-1:0] strike_r;
  logic [DESC_CNT_W-1:0] struck_deq_r[NUM_QUEUES];
  logic                  unscheduled;
  logic                  lost;

  assign unscheduled = i_enq_count[walk_r] != i_deq_count[walk_r] && !i_listed[walk_r]
      && !i_away[walk_r];
  assign lost = unscheduled && strike_r[walk_r] && i_deq_count[walk_r] == struck_deq_r[walk_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init_busy) begin
      walk_r   <= '0;
      strike_r <= '0;
    end else begin
      walk_r <= walk_r == QADDR_W'(NUM_QUEUES - 1) ? '0 : walk_r + 1'b1;
      strike_r[walk_r] <= unscheduled;
      struck_deq_r[walk_r] <= i_deq_count[walk_r];

      // An append after the visit clears its strike, also when it is of the
      // queue being visited
      if (i_append && int'(i_append_qid) < NUM_QUEUES) begin
        strike_r[QADDR_W'(i_append_qid)] <= 1'b0;
      end
    end
  end

  a_queue_with_packets_scheduled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init_busy) !lost)
  else $error("queue %0d holds %0d packets in no list, flight or wheel", $sampled(walk_r),
              $sampled(i_enq_count[walk_r] - i_deq_count[walk_r]));

endmodule

bind gtm_top gtm_queue_members #(
    .NUM_QUEUES(NUM_QUEUES)
) u_members_check (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_init_busy (u_queue_manager.init_r || u_sched.u_queue_sched.init_busy_r),
    .i_enq_count (u_queue_manager.u_enq_count_peek.g_array.mem_r),
    .i_deq_count (u_queue_manager.u_deq_count_peek.g_array.mem_r),
    .i_listed    (u_sched.u_queue_sched.u_away.append_tog_r
        ^ u_sched.u_queue_sched.u_away.leave_tog_r),
    .i_away      (u_sched.u_queue_sched.u_away.away_r),
    .i_append    (u_sched.u_queue_sched.append),
    .i_append_qid(u_sched.u_queue_sched.append_qid)
);
