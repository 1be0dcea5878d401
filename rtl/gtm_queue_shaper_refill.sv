// Refill of a cold bucket operation: the rate times the elapsed cycles, in
// four 16-bit partial products over three stages. The product is saturated
// above any burst plus any debt. The refill keeps its own stages, because the
// shared multiplier would add three cycles to every cold charge.
module gtm_queue_shaper_refill
  import gtm_pkg::*;
#(
    parameter int PROD_W = 50,
    parameter int PROD_SAT_LOG2 = 49
) (
    input logic i_clk,

    // Operands registered in the first cold stage
    input logic [RATE_W-1:0] i_rate,
    input logic [      31:0] i_elapsed,

    // Product, three cycles later
    output logic [PROD_W-1:0] o_prod
);

  logic [31:0] pp_r       [4];
  logic [32:0] mid_r;
  logic [31:0] low_r;
  logic [29:0] high_r;
  logic [32:0] low_sum_r;
  logic [30:0] high_sum_r;
  logic [30:0] high_carry;

  // Partial products
  always_ff @(posedge i_clk) begin
    pp_r[0] <= 32'(i_rate[15:0]) * 32'(i_elapsed[15:0]);
    pp_r[1] <= 32'(i_rate[15:0]) * 32'(i_elapsed[31:16]);
    pp_r[2] <= 32'(i_rate[29:16]) * 32'(i_elapsed[15:0]);
    pp_r[3] <= 32'(i_rate[29:16]) * 32'(i_elapsed[31:16]);
  end

  // Middle terms
  always_ff @(posedge i_clk) begin
    mid_r  <= 33'(pp_r[1]) + 33'(pp_r[2]);
    low_r  <= pp_r[0];
    high_r <= pp_r[3][29:0];
  end

  // Halves
  always_ff @(posedge i_clk) begin
    low_sum_r  <= 33'(low_r) + {1'b0, mid_r[15:0], 16'h0000};
    high_sum_r <= 31'(high_r) + 31'(mid_r[32:16]);
  end

  // Carry and saturation
  assign high_carry = high_sum_r + 31'(low_sum_r[32]);
  assign o_prod = high_carry >= 31'(2 ** (PROD_SAT_LOG2 - 32)) ? PROD_W'(2 ** PROD_SAT_LOG2)
      : PROD_W'({high_carry[PROD_SAT_LOG2-33:0], low_sum_r[31:0]});

`ifndef SYNTHESIS
  // Checks
  a_rate_fits :
  assert property (@(posedge i_clk) RATE_W <= 30 && PROD_SAT_LOG2 > 32 && PROD_SAT_LOG2 < PROD_W);
`endif

endmodule
