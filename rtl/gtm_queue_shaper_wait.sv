// Open cycle of a queue bucket left closed beyond the soon window. The debt
// is multiplied by the reciprocal of the rate, shifted down and rounded up,
// so a bucket is never opened early, and the closed reply names the cycle.
// The reply carries the count of its operation, by which the scheduler
// tells a reply of the queue's newest operation from an older one.
module gtm_queue_shaper_wait
  import gtm_pkg::*;
#(
    parameter int TIME_W = 32,
    parameter int DEBT_W = 44,
    parameter int OPEN_LEVEL_W = 32
) (
    input logic              i_clk,
    input logic              i_rst_n,

    // Closed result of the level stages, debt and reciprocal registered,
    // and whether it takes a closed reply
    input logic                      i_valid,
    input logic                      i_late,
    input qid_t                      i_qid,
    input logic [SHAPER_OP_COUNT_W-1:0] i_count,
    input logic [TIME_W-1:0]         i_when,
    input logic [DEBT_W-1:0]         i_debt,
    input logic [SHAPER_RECIP_W-1:0] i_recip,
    input logic [RATE_W-1:0]         i_rate,
    input logic [OPEN_LEVEL_W-1:0]   i_level,
    input logic [SHAPER_CHARGE_W-1:0] i_foresee,

    // Record written by the result stage
    input logic i_written_valid,
    input qid_t i_written_qid,

    output logic              o_closed_valid,
    output qid_t              o_closed_qid,
    output logic [SHAPER_OP_COUNT_W-1:0] o_closed_count,
    output logic [TIME_W-1:0] o_closed_time,
    output logic              o_closed_cut,

    // Level at the open cycle, and that cycle
    output logic                    o_reopen_valid,
    output qid_t                    o_reopen_qid,
    output logic [OPEN_LEVEL_W-1:0] o_reopen_level,
    output logic [TIME_W-1:0]       o_reopen_time,
    // Even the foreseen next charge, made up to 31 cycles after the open
    // cycle, closes the bucket beyond the soon window
    output logic                    o_reopen_far
);

  localparam int WAIT_W = 34;
  localparam int RECIP_SHIFT = 43;
  // The multiplier gives every bit above the shift, so that its own check
  // never sees the unset registers of its first cycles; the wait is checked
  // here, on valid operations only
  localparam int PRODUCT_W = 80 - RECIP_SHIFT;
  // A closed bucket waits at most a quarter of the horizon in the wheel
  localparam int CUT_LOG2 = TIME_W - 3;
  localparam int STAGES = SHAPER_MUL_LATENCY;
  // Cycles of refill after the open cycle within which a charge is hot, and
  // the soon window after it
  localparam int FAR_CYCLES = 31 + 15;
  localparam int FAR_W = SHAPER_CHARGE_W + RATE_FRAC_W + 2;

  typedef logic [TIME_W-1:0] time_t;

  typedef struct packed {
    logic  valid;
    logic  late;
    logic  reopen;
    qid_t  qid;
    logic [SHAPER_OP_COUNT_W-1:0] count;
    time_t when;
  } wait_op_t;

  typedef struct packed {
    logic                    valid;
    qid_t                    qid;
    logic [OPEN_LEVEL_W-1:0] level;
    time_t                   when;
    logic signed [FAR_W-1:0] far_below;
  } reopen_op_t;

  wait_op_t            op_r          [1:STAGES];
  logic   [PRODUCT_W-1:0] wait_product;
  logic   [WAIT_W-1:0] wait_cycles;
  logic                cut;
  logic [RATE_W-1:0]   rate_r        [1:STAGES];
  logic [OPEN_LEVEL_W-1:0] level_r   [1:STAGES];
  logic [SHAPER_CHARGE_W-1:0] foresee_r [1:STAGES];
  reopen_op_t          reopen_out_r;
  reopen_op_t          reopen_r      [1:STAGES+1];
  time_t               reopen_wait_r;
  logic [RATE_W-1:0]   reopen_rate_r;
  // Only the low bits of the refill enter the level at the open cycle
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TIME_W+RATE_W-1:0] reopen_refill;
  /* verilator lint_on UNUSEDSIGNAL */

  // Operations beside the multiply. A newer record of the queue ends the
  // claim of an operation on its level at the open cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= STAGES; stage++) begin
        op_r[stage] <= '0;
      end
    end else begin
      op_r[1] <= '{
          valid: i_valid,
          late: i_late,
          reopen: i_valid,
          qid: i_qid,
          count: i_count,
          when: i_when
      };
      for (int stage = 2; stage <= STAGES; stage++) begin
        op_r[stage] <= op_r[stage-1];
        op_r[stage].reopen <= op_r[stage-1].reopen
            && !(i_written_valid && i_written_qid == op_r[stage-1].qid);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rate_r[1]    <= i_rate;
    level_r[1]   <= i_level;
    foresee_r[1] <= i_foresee;
    for (int stage = 2; stage <= STAGES; stage++) begin
      rate_r[stage]    <= rate_r[stage-1];
      level_r[stage]   <= level_r[stage-1];
      foresee_r[stage] <= foresee_r[stage-1];
    end
  end

  gtm_mul_pipe #(
      .A_W     (DEBT_W),
      .B_W     (SHAPER_RECIP_W),
      .SHIFT   (RECIP_SHIFT),
      .ROUND_UP(1'b1),
      .OUT_W   (PRODUCT_W)
  ) u_wait_mul (
      .i_clk    (i_clk),
      .i_a      (i_debt),
      .i_b      (i_recip),
      .o_product(wait_product)
  );

  assign wait_cycles = wait_product[WAIT_W-1:0];

  // Closed reply. A wait beyond the cut is shortened to it, and the queue is
  // refreshed when the wheel gives it back.
  assign cut = wait_cycles >= WAIT_W'(2 ** CUT_LOG2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_closed_valid <= 1'b0;
    end else begin
      o_closed_valid <= op_r[STAGES].valid && op_r[STAGES].late;
    end
  end

  always_ff @(posedge i_clk) begin
    o_closed_qid   <= op_r[STAGES].qid;
    o_closed_count <= op_r[STAGES].count;
    o_closed_time  <= op_r[STAGES].when + (cut ? time_t'(2 ** CUT_LOG2) : time_t'(wait_cycles));
    o_closed_cut   <= cut;
  end

  // Level at the open cycle. It lies below twice the rate, so its low bits
  // are the sum of those of the level and of the refill.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= STAGES + 1; stage++) begin
        reopen_r[stage].valid <= 1'b0;
      end
    end else begin
      reopen_r[1].valid <= op_r[STAGES].valid && op_r[STAGES].reopen && !cut
          && !(i_written_valid && i_written_qid == op_r[STAGES].qid);
      for (int stage = 2; stage <= STAGES + 1; stage++) begin
        reopen_r[stage].valid <= reopen_r[stage-1].valid
            && !(i_written_valid && i_written_qid == reopen_r[stage-1].qid);
      end
      reopen_out_r.valid <= reopen_r[STAGES+1].valid
          && !(i_written_valid && i_written_qid == reopen_r[STAGES+1].qid);
    end
  end

  always_ff @(posedge i_clk) begin
    reopen_r[1].qid   <= op_r[STAGES].qid;
    reopen_r[1].level <= level_r[STAGES];
    reopen_r[1].when  <= op_r[STAGES].when + time_t'(wait_cycles);
    // The foreseen charge less the refill of FAR_CYCLES, which the level at
    // the open cycle must stay below. No foresight gives no such charge.
    reopen_r[1].far_below <= foresee_r[STAGES] == '0 ? '0
        : $signed({2'b00, foresee_r[STAGES], RATE_FRAC_W'(0)})
        - $signed(FAR_W'(rate_r[STAGES]) * FAR_W'(FAR_CYCLES));
    reopen_wait_r     <= time_t'(wait_cycles);
    reopen_rate_r     <= rate_r[STAGES];
    for (int stage = 2; stage <= STAGES + 1; stage++) begin
      reopen_r[stage].qid   <= reopen_r[stage-1].qid;
      reopen_r[stage].level <= reopen_r[stage-1].level;
      reopen_r[stage].when  <= reopen_r[stage-1].when;
      reopen_r[stage].far_below <= reopen_r[stage-1].far_below;
    end
    reopen_out_r.qid       <= reopen_r[STAGES+1].qid;
    reopen_out_r.level     <= reopen_r[STAGES+1].level + reopen_refill[OPEN_LEVEL_W-1:0];
    reopen_out_r.when      <= reopen_r[STAGES+1].when;
    reopen_out_r.far_below <= reopen_r[STAGES+1].far_below;
  end

  gtm_mul_pipe #(
      .A_W  (TIME_W),
      .B_W  (RATE_W),
      .OUT_W(TIME_W + RATE_W)
  ) u_reopen_mul (
      .i_clk    (i_clk),
      .i_a      (reopen_wait_r),
      .i_b      (reopen_rate_r),
      .o_product(reopen_refill)
  );

  // A record written in the cycle of the write still ends the claim
  assign o_reopen_valid = reopen_out_r.valid
      && !(i_written_valid && i_written_qid == reopen_out_r.qid);
  assign o_reopen_qid   = reopen_out_r.qid;
  assign o_reopen_level = reopen_out_r.level;
  assign o_reopen_time  = reopen_out_r.when;
  assign o_reopen_far   = $signed({{(FAR_W - OPEN_LEVEL_W){1'b0}}, reopen_out_r.level})
      < $signed(reopen_out_r.far_below);

`ifndef SYNTHESIS
  // A bucket closed beyond the soon window waits at least that long
  a_wait_beyond_soon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_r[STAGES].valid |-> wait_cycles > WAIT_W'(1) && wait_product[PRODUCT_W-1:WAIT_W] == '0);
`endif

endmodule
