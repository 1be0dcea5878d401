// Simulation model of the fakeram7_128x64 macro
module fakeram7_128x64 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [6:0] addr_in,
    input logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  gtm_macro_sp_model #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .i_clk(clk),
      .i_ce(ce_in),
      .i_we(we_in),
      .i_addr(addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule
