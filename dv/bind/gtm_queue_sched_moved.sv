// Moved flags against class list membership, bound into gtm_queue_sched
module gtm_queue_sched_moved #(
    parameter  int NUM_QUEUES = 4096,
    localparam int QADDR_W    = $clog2(NUM_QUEUES)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [NUM_QUEUES-1:0] i_moved,
    input logic                  i_clear_valid,
    input logic [   QADDR_W-1:0] i_clear_addr,
    input logic [NUM_QUEUES-1:0] i_listed
);

  // A flag whose clear is pending belongs to a queue that has just left
  logic [NUM_QUEUES-1:0] moved_leaving;

  always_comb begin
    moved_leaving = '0;
    if (i_clear_valid) begin
      moved_leaving[i_clear_addr] = 1'b1;
    end
  end

  a_moved_only_members :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_moved & ~i_listed & ~moved_leaving) == '0);

endmodule

bind gtm_queue_sched gtm_queue_sched_moved #(
    .NUM_QUEUES(NUM_QUEUES)
) u_moved_checks (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_moved      (u_visit.moved_r),
    .i_clear_valid(u_visit.moved_clear_r.valid),
    .i_clear_addr (u_visit.moved_clear_r.addr),
    .i_listed     (u_away.append_tog_r ^ u_away.leave_tog_r)
);
