// Pipelined unsigned multiplier of the bucket pipelines. The product of an
// operand of up to 48 bits and one of up to 32 bits is built from 24 partial
// products of 8 by 8 bits, summed by weight over four stages, then shifted
// right by SHIFT and, with ROUND_UP set, rounded up. The result leaves
// SHAPER_MUL_LATENCY cycles after its operands, which must come from
// registers.
module gtm_mul_pipe
  import gtm_pkg::*;
#(
    parameter int A_W = 48,
    parameter int B_W = 32,
    parameter int SHIFT = 0,
    parameter bit ROUND_UP = 1'b0,
    parameter int OUT_W = 48
) (
    input  logic             i_clk,
    input  logic [  A_W-1:0] i_a,
    input  logic [  B_W-1:0] i_b,
    output logic [OUT_W-1:0] o_product
);

  localparam int PROD_W = 80;
  localparam int COL_W = 34;

  function automatic int column_of(int weight);
    return weight / 2 > 3 ? 3 : weight / 2;
  endfunction

  if (A_W < 1 || A_W > 48 || B_W < 1 || B_W > 32) begin : g_bad_width
    $error("gtm_mul_pipe takes operands of at most 48 and 32 bits");
  end

  if (SHIFT < 0 || SHIFT >= PROD_W || OUT_W < 1 || OUT_W > PROD_W - SHIFT) begin : g_bad_shift
    $error("gtm_mul_pipe: SHIFT and OUT_W must lie inside the 80-bit product");
  end

  logic [      47:0] a;
  logic [      31:0] b;
  logic [      15:0] part_r     [6] [4];
  logic [ COL_W-1:0] col        [4];
  logic [      31:0] col0_r;
  logic [      32:0] col1_r;
  logic [      32:0] col2_r;
  logic [      31:0] col3_r;
  logic [      32:0] low_r;
  logic [      33:0] mid_r;
  logic [      31:0] top_r;
  logic [      31:0] prod_low_r;
  logic [      16:0] mid_low_r;
  logic [      34:0] mid_high_r;
  logic [PROD_W-1:0] prod;
  logic [PROD_W-1:0] prod_r;
  logic [PROD_W-1:0] shifted;
  logic              sticky;

  // Operands widened by assignment, since a cast of a full-width operand is
  // refused by lint
  always_comb begin
    a = '0;
    a[A_W-1:0] = i_a;
    b = '0;
    b[B_W-1:0] = i_b;
  end

  // Partial products of 8 by 8 bits, because products of 16 by 16 bits from
  // the operand registers missed the clock in the full build
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 6; i++) begin
      for (int j = 0; j < 4; j++) begin
        part_r[i][j] <= 16'(a[8*i+:8]) * 16'(b[8*j+:8]);
      end
    end
  end

  // Columns of weight 0, 16, 32 and 48. A product of weight 8 (i + j) goes
  // into the column at or below it, and the one of weight 64 into the last.
  always_comb begin
    for (int column = 0; column < 4; column++) begin
      col[column] = '0;
    end
    for (int i = 0; i < 6; i++) begin
      for (int j = 0; j < 4; j++) begin
        col[column_of(i+j)] = col[column_of(i+j)] +
            (COL_W'(part_r[i][j]) << (8 * (i + j) - 16 * column_of(i + j)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    col0_r <= 32'(col[0]);
    col1_r <= 33'(col[1]);
    col2_r <= 33'(col[2]);
    col3_r <= 32'(col[3]);
  end

  // Bits 0 to 32, and the column of weight 32 with the upper half of weight 16
  always_ff @(posedge i_clk) begin
    low_r <= 33'(col0_r) + {1'b0, col1_r[15:0], 16'h0000};
    mid_r <= 34'(col2_r) + 34'(col1_r[32:16]);
    top_r <= col3_r;
  end

  // Bits 32 and up, split at bit 48 so no add is wider than 35 bits
  always_ff @(posedge i_clk) begin
    prod_low_r <= low_r[31:0];
    mid_low_r  <= 17'(mid_r[15:0]) + 17'(low_r[32]);
    mid_high_r <= 35'(mid_r[33:16]) + 35'(top_r);
  end

  assign prod = {32'(mid_high_r + 35'(mid_low_r[16])), mid_low_r[15:0], prod_low_r};

  always_ff @(posedge i_clk) begin
    prod_r <= prod;
  end

  // Shift and round
  assign shifted = prod_r >> SHIFT;
  if (SHIFT > 0) begin : g_sticky
    assign sticky = ROUND_UP && prod_r[SHIFT-1:0] != '0;
  end else begin : g_exact
    assign sticky = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    o_product <= OUT_W'(shifted) + OUT_W'(sticky);
  end

`ifndef SYNTHESIS
  // Checked on the operands, because the pipeline registers are not reset
  // and may hold any value until the first operands have passed through
  logic [PROD_W-1:0] operand_product;

  assign operand_product = (PROD_W'(a) * PROD_W'(b)) >> SHIFT;

  a_fits :
  assert property (@(posedge i_clk) (operand_product >> OUT_W) == '0 || $isunknown({i_a, i_b}))
  else $error("gtm_mul_pipe: product does not fit OUT_W bits after the shift");
`endif

endmodule
