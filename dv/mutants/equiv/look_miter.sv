// Miter of the queue buckets' look-up and a copy with one mutant row applied
module gtm_look_miter
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    // 1: the open wait must match in every state. 0: only as the queue
    // scheduler reads it.
    parameter bit EXACT_WAIT = 1,
    localparam int SOON = 15,
    localparam int QADDR_W = $clog2(NUM_QUEUES),
    localparam int SOON_WAIT_W = $clog2(SOON + 1),
    localparam int OPEN_SPAN = 2 * SOON,
    localparam int NEXT_W = $clog2(2 * SOON + 1),
    localparam int AGE_W = $clog2(31 + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_look_valid,
    input logic [QADDR_W-1:0] i_look_qaddr,
    input logic               i_hold,
    input logic               i_shaped,
    input logic               i_late_open,
    input logic               i_issue_valid,
    input logic [QADDR_W-1:0] i_issue_qaddr,
    input logic               i_issue_hot,
    input logic               i_issue_defer,
    input logic               i_record_full,
    input logic               i_record_reopen,
    input logic               i_record_reopen_far,
    input logic               i_y_valid,
    input logic               i_y_hot,
    input logic               i_y_deferred,
    input logic [OPEN_SPAN:0] i_y_soon,
    input logic               i_y_next_valid,
    input logic               i_y_next_far,
    input logic [ NEXT_W-1:0] i_y_next_cycle
);

  // Outputs of one copy, in the order of the ports
  typedef struct packed {
    logic                   look_valid;
    logic [AGE_W-1:0]       look_age;
    logic                   shaped;
    logic                   open;
    logic                   soon;
    logic [SOON_WAIT_W-1:0] open_wait;
    logic                   next_valid;
    logic [NEXT_W-1:0]      next_wait;
    logic                   next_far;
    logic                   hot;
    logic                   reply_due;
  } look_out_t;

  look_out_t       gold;
  look_out_t       mutant;
  logic            rst_n;
  logic            rst_n_r = 1'b0;
  logic      [1:0] steps_r = '0;

  // Reset in the first cycle, free after it
  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
    steps_r <= steps_r == 2'd2 ? steps_r : steps_r + 2'd1;
  end

  assign rst_n = rst_n_r && i_rst_n;

  gtm_queue_shaper_look #(
      .NUM_QUEUES(NUM_QUEUES),
      .SOON      (SOON)
  ) u_gold (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_look_valid  (i_look_valid),
      .i_look_qaddr  (i_look_qaddr),
      .i_hold        (i_hold),
      .i_shaped      (i_shaped),
      .i_late_open   (i_late_open),
      .o_look_valid  (gold.look_valid),
      .o_look_age    (gold.look_age),
      .o_shaped      (gold.shaped),
      .o_open        (gold.open),
      .o_soon        (gold.soon),
      .o_open_wait   (gold.open_wait),
      .o_next_valid  (gold.next_valid),
      .o_next_wait   (gold.next_wait),
      .o_next_far    (gold.next_far),
      .o_hot         (gold.hot),
      .o_reply_due   (gold.reply_due),
      .i_issue_valid (i_issue_valid),
      .i_issue_qaddr (i_issue_qaddr),
      .i_issue_hot   (i_issue_hot),
      .i_issue_defer (i_issue_defer),
      .i_record_full (i_record_full),
      .i_record_reopen(i_record_reopen),
      .i_record_reopen_far(i_record_reopen_far),
      .i_y_valid     (i_y_valid),
      .i_y_hot       (i_y_hot),
      .i_y_deferred  (i_y_deferred),
      .i_y_soon      (i_y_soon),
      .i_y_next_valid(i_y_next_valid),
      .i_y_next_far  (i_y_next_far),
      .i_y_next_cycle(i_y_next_cycle)
  );

  // Elaborated apart with the same sizes and renamed, so it takes no
  // parameters here
  gtm_queue_shaper_look_mutant u_mutant (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_look_valid  (i_look_valid),
      .i_look_qaddr  (i_look_qaddr),
      .i_hold        (i_hold),
      .i_shaped      (i_shaped),
      .i_late_open   (i_late_open),
      .o_look_valid  (mutant.look_valid),
      .o_look_age    (mutant.look_age),
      .o_shaped      (mutant.shaped),
      .o_open        (mutant.open),
      .o_soon        (mutant.soon),
      .o_open_wait   (mutant.open_wait),
      .o_next_valid  (mutant.next_valid),
      .o_next_wait   (mutant.next_wait),
      .o_next_far    (mutant.next_far),
      .o_hot         (mutant.hot),
      .o_reply_due   (mutant.reply_due),
      .i_issue_valid (i_issue_valid),
      .i_issue_qaddr (i_issue_qaddr),
      .i_issue_hot   (i_issue_hot),
      .i_issue_defer (i_issue_defer),
      .i_record_full (i_record_full),
      .i_record_reopen(i_record_reopen),
      .i_record_reopen_far(i_record_reopen_far),
      .i_y_valid     (i_y_valid),
      .i_y_hot       (i_y_hot),
      .i_y_deferred  (i_y_deferred),
      .i_y_soon      (i_y_soon),
      .i_y_next_valid(i_y_next_valid),
      .i_y_next_far  (i_y_next_far),
      .i_y_next_cycle(i_y_next_cycle)
  );

  // Open flags of the span that stay set once they rise
  function automatic logic rising(logic [OPEN_SPAN:0] flags);
    logic ok;
    ok = 1'b1;
    for (int cycles = 0; cycles < OPEN_SPAN; cycles++) begin
      if (flags[cycles] && !flags[cycles+1]) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // The open wait as the queue scheduler reads it. It parks a queue above 2
  // and holds a class above 1, and takes the value only then.
  function automatic logic [SOON_WAIT_W-1:0] sched_view(logic [SOON_WAIT_W-1:0] wait_cycles);
    return wait_cycles > SOON_WAIT_W'(1) ? wait_cycles : '0;
  endfunction

  // The bucket pipeline's open flags rise once and stay, as proved on their
  // own. Their first cycle after power-up is left free, because their
  // registers are not loaded yet.
  always_comb begin
    if (!EXACT_WAIT && steps_r != 2'd0) begin
      assume (rising(i_y_soon));
    end
  end

  // Search flags are clear unless the current index is 2 or more
  always_comb begin
    assert (u_gold.gate_vec == '0 || u_gold.gate_idx >= 2);
  end

  // Every other output
  always_comb begin
    assert (mutant.look_valid == gold.look_valid);
    assert (mutant.look_age == gold.look_age);
    assert (mutant.shaped == gold.shaped);
    assert (mutant.open == gold.open);
    assert (mutant.soon == gold.soon);
    assert (mutant.next_valid == gold.next_valid);
    assert (mutant.next_wait == gold.next_wait);
    assert (mutant.next_far == gold.next_far);
    assert (mutant.hot == gold.hot);
    assert (mutant.reply_due == gold.reply_due);
  end

  // The open wait. The scheduler reads it only for a shaped queue whose
  // bucket opens within the soon window. In the cycle after the power-up
  // reset the look-up registers still hold a match found in the history
  // before reset cleared it. The scheduler's update stage is empty then, so
  // that cycle is left out.
  always_comb begin
    if (EXACT_WAIT) begin
      assert (mutant.open_wait == gold.open_wait);
    end else if (steps_r == 2'd2 && gold.shaped && gold.soon) begin
      assert (!u_gold.gate_exact || rising(u_gold.gate_vec[OPEN_SPAN:0]));
      assert (!gold.open || gold.open_wait <= SOON_WAIT_W'(1));
      assert (sched_view(mutant.open_wait) == sched_view(gold.open_wait));
    end
  end

endmodule
