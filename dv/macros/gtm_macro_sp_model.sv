// Behavioural model of a single-port SRAM macro of the PDK
module gtm_macro_sp_model #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 8,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // The Liberty view gives no output hold, so only a read leaves defined data
  // on the output. An unknown control corrupts the whole array.
  always_ff @(posedge i_clk) begin
    if ($isunknown(i_ce) || (i_ce && $isunknown({i_we, i_addr}))) begin
      for (int index = 0; index < DEPTH; index++) begin
        mem_r[index] <= 'x;
      end
      o_rdata <= 'x;
    end else if (i_ce && i_we) begin
      mem_r[i_addr] <= i_wdata;
      o_rdata <= 'x;
    end else if (i_ce) begin
      o_rdata <= mem_r[i_addr];
    end else begin
      o_rdata <= 'x;
    end
  end

endmodule
