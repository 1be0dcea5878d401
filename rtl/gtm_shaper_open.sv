// Open cycle of a closed bucket: the debt times the reciprocal of the rate,
// rounded up so that a bucket never opens early, added to the cycle of its
// pass. A newer result of the same bucket voids the computation, so every
// open cycle written comes from the newest pass. Only the low OPEN_W bits of
// the open cycle are kept, and a longer wait is cut to a horizon of a quarter
// of their range, at which the bucket gets a fresh pass.
module gtm_shaper_open
  import gtm_pkg::*;
#(
    parameter int NUM_BUCKETS = 128,
    parameter int TIME_W = 32,
    parameter int OPEN_W = 16,
    parameter int DEBT_W = 20
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [OPEN_W-1:0] i_time,

    // Result of the refill
    input logic                           i_result_valid,
    input logic [$clog2(NUM_BUCKETS)-1:0] i_result_idx,
    input logic [             OPEN_W-1:0] i_result_when,
    input logic                           i_result_closed,
    input logic [ DEBT_W+RATE_FRAC_W-1:0] i_result_debt,
    input logic [     SHAPER_RECIP_W-1:0] i_result_recip,

    // Whether a computation of one bucket is under way
    input  logic [$clog2(NUM_BUCKETS)-1:0] i_query_idx,
    output logic                           o_query_hit,

    output logic                           o_open_valid,
    output logic [$clog2(NUM_BUCKETS)-1:0] o_open_idx,
    output logic [             OPEN_W-1:0] o_open_time,
    output logic                           o_open_far,
    output logic                           o_open_due
);

  localparam int IDX_W = $clog2(NUM_BUCKETS);
  localparam int WAIT_W = 34;
  localparam int HORIZON_LOG2 = OPEN_W - 2;
  localparam int RECIP_SHIFT = 43;
  localparam int LAST = 1 + SHAPER_MUL_LATENCY;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [OPEN_W-1:0] open_t;

  typedef struct packed {
    logic  valid;
    idx_t  idx;
    open_t when;
  } op_t;

  op_t                            stage_r     [1:LAST];
  logic  [                LAST:1] kill;
  logic  [DEBT_W+RATE_FRAC_W-1:0] debt_r;
  logic  [    SHAPER_RECIP_W-1:0] recip_r;
  logic  [            WAIT_W-1:0] wait_cycles;
  open_t                          since_r;

  always_comb begin
    for (int stage = 1; stage <= LAST; stage++) begin
      kill[stage] = i_result_valid && stage_r[stage].valid && stage_r[stage].idx == i_result_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= LAST; stage++) begin
        stage_r[stage] <= '0;
      end
    end else begin
      stage_r[1] <= '{
          valid: i_result_valid && i_result_closed,
          idx: i_result_idx,
          when: i_result_when
      };
      for (int stage = 2; stage <= LAST; stage++) begin
        stage_r[stage] <= stage_r[stage-1];
        stage_r[stage].valid <= stage_r[stage-1].valid && !kill[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    debt_r  <= i_result_debt;
    recip_r <= i_result_recip;
  end

  // Debt times reciprocal, shifted down and rounded up
  gtm_mul_pipe #(
      .A_W     (DEBT_W + RATE_FRAC_W),
      .B_W     (SHAPER_RECIP_W),
      .SHIFT   (RECIP_SHIFT),
      .ROUND_UP(1'b1),
      .OUT_W   (WAIT_W)
  ) u_wait_mul (
      .i_clk    (i_clk),
      .i_a      (debt_r),
      .i_b      (recip_r),
      .o_product(wait_cycles)
  );

  always_comb begin
    o_query_hit = 1'b0;
    for (int stage = 1; stage <= LAST; stage++) begin
      if (stage_r[stage].valid && stage_r[stage].idx == i_query_idx) begin
        o_query_hit = 1'b1;
      end
    end
  end

  // A wait beyond the horizon is cut to it, and the bucket is refreshed there
  assign o_open_far = wait_cycles >= WAIT_W'(2 ** HORIZON_LOG2);
  assign o_open_time = o_open_far ? stage_r[LAST].when + open_t'(2 ** HORIZON_LOG2)
      : stage_r[LAST].when + open_t'(wait_cycles);
  assign o_open_valid = stage_r[LAST].valid && !kill[LAST];
  assign o_open_idx = stage_r[LAST].idx;

  // Due already in the cycle after the write-back: the wait is no longer than
  // the cycles since the pass's time
  always_ff @(posedge i_clk) begin
    since_r <= i_time + open_t'(2) - stage_r[LAST-1].when;
  end

  assign o_open_due = !o_open_far && wait_cycles <= WAIT_W'(since_r);

`ifndef SYNTHESIS
  a_time_wide_enough :
  assert property (@(posedge i_clk) TIME_W >= 16 && TIME_W <= 32 && OPEN_W >= 8 && OPEN_W <= TIME_W);
`endif

endmodule
