// Open flags of a queue bucket operation rise once and stay within their span
module gtm_open_flags_formal
  import gtm_pkg::*;
#(
    // Flags PAIR and PAIR + 1 are checked. The prover takes one pair in
    // seconds, and all of the window at once not within 5 minutes.
    parameter int PAIR = 0,
    localparam int SOON = 15,
    // As the bucket pipeline sets it
    localparam int SUM_W = 51,
    localparam int OPEN_SPAN = 2 * SOON,
    localparam int NEXT_W = $clog2(2 * SOON + 1)
) (
    input logic                              i_clk,
    input logic signed [          SUM_W-1:0] i_sum,
    input logic signed [          SUM_W-1:0] i_burst,
    input logic        [         RATE_W-1:0] i_rate,
    input logic        [SHAPER_CHARGE_W-1:0] i_charge,
    input logic        [SHAPER_CHARGE_W-1:0] i_foresee,
    input logic                              i_capped
);

  logic [OPEN_SPAN:0] soon;
  logic               next_valid;
  logic [ NEXT_W-1:0] next_cycle;
  logic               loaded_r = 1'b0;

  always_ff @(posedge i_clk) begin
    loaded_r <= 1'b1;
  end

  gtm_queue_shaper_open #(
      .SOON (SOON),
      .SUM_W(SUM_W)
  ) u_open (
      .i_clk       (i_clk),
      .i_sum       (i_sum),
      .i_burst     (i_burst),
      .i_rate      (i_rate),
      .i_charge    (i_charge),
      .i_foresee   (i_foresee),
      .i_capped    (i_capped),
      .o_soon      (soon),
      .o_next_valid(next_valid),
      .o_next_cycle(next_cycle)
  );

  // The flag registers hold nothing known before their first load
  always_comb begin
    if (loaded_r) begin
      assert (PAIR < OPEN_SPAN && (!soon[PAIR] || soon[PAIR+1]));
    end
  end

endmodule
