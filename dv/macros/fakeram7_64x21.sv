// Simulation model of the fakeram7_64x21 macro
module fakeram7_64x21 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [20:0] wd_in,
    output logic [20:0] rd_out
);

  gtm_macro_sp_model #(
      .DEPTH(64),
      .WIDTH(21)
  ) u_model (
      .i_clk(clk),
      .i_ce(ce_in),
      .i_we(we_in),
      .i_addr(addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule
