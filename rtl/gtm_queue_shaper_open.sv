// Open flags of a bucket operation for each of the next cycles. In the level
// stage we compare the refilled level against the charge less the refill of
// each cycle, with and without the cap, so that the result stage only
// selects. The same is done after a second, foreseen charge, whose first open
// cycle is then found by priority.
module gtm_queue_shaper_open
  import gtm_pkg::*;
#(
    parameter int SOON = 15,
    parameter int SUM_W = 51,
    localparam int OPEN_SPAN = 2 * SOON,
    localparam int NEXT_SPAN = 2 * SOON,
    localparam int NEXT_W = $clog2(2 * SOON + 1)
) (
    input logic i_clk,

    // Level stage: refilled level, burst, rate and charges
    input logic signed [          SUM_W-1:0] i_sum,
    input logic signed [          SUM_W-1:0] i_burst,
    input logic        [         RATE_W-1:0] i_rate,
    input logic        [SHAPER_CHARGE_W-1:0] i_charge,
    input logic        [SHAPER_CHARGE_W-1:0] i_foresee,

    // Result stage: whether the refill reached the burst
    input  logic               i_capped,
    output logic [OPEN_SPAN:0] o_soon,
    output logic               o_next_valid,
    output logic               o_next_far,
    output logic [ NEXT_W-1:0] o_next_cycle
);

  localparam int FRAC_W = RATE_FRAC_W;

  typedef logic signed [SUM_W-1:0] sum_t;

  sum_t               key          [OPEN_SPAN+1];
  sum_t               key_next     [NEXT_SPAN+1];
  logic [OPEN_SPAN:0] open_sum_r;
  logic [OPEN_SPAN:0] open_burst_r;
  logic [NEXT_SPAN:0] next_sum_r;
  logic [NEXT_SPAN:0] next_burst_r;
  logic               foresee_r;
  logic [NEXT_SPAN:0] next;

  // Level needed after each cycle of refill
  always_comb begin
    for (int cycles = 0; cycles <= OPEN_SPAN; cycles++) begin
      key[cycles] = sum_t'({i_charge, FRAC_W'(0)}) - sum_t'(i_rate) * sum_t'(cycles);
    end
  end

  // The same after a second, foreseen charge, which refill makes exact for
  // any cycle of that charge at or after this one's open cycle
  always_comb begin
    for (int cycles = 0; cycles <= NEXT_SPAN; cycles++) begin
      key_next[cycles] = sum_t'({i_charge, FRAC_W'(0)}) + sum_t'({i_foresee, FRAC_W'(0)})
          - sum_t'(i_rate) * sum_t'(cycles);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int cycles = 0; cycles <= OPEN_SPAN; cycles++) begin
      open_sum_r[cycles]   <= i_sum >= key[cycles];
      open_burst_r[cycles] <= i_burst >= key[cycles];
    end
    foresee_r <= i_foresee != '0;
    for (int cycles = 0; cycles <= NEXT_SPAN; cycles++) begin
      next_sum_r[cycles]   <= i_sum >= key_next[cycles];
      next_burst_r[cycles] <= i_burst >= key_next[cycles];
    end
  end

  // Selection by the cap
  assign o_soon = i_capped ? open_burst_r : open_sum_r;
  assign next   = i_capped ? next_burst_r : next_sum_r;

  always_comb begin
    o_next_valid = 1'b0;
    o_next_cycle = '0;
    for (int cycles = NEXT_SPAN; cycles >= 0; cycles--) begin
      if (next[cycles]) begin
        o_next_valid = foresee_r;
        o_next_cycle = NEXT_W'(cycles);
      end
    end
  end

  assign o_next_far = foresee_r && next == '0;

`ifndef SYNTHESIS
  // Checks
  a_key_fits :
  assert property (@(posedge i_clk) SUM_W > RATE_W + NEXT_W + 1 && SUM_W > SHAPER_CHARGE_W + FRAC_W + 2);
`endif

endmodule
