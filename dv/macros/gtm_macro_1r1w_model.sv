// Behavioural model of a one-read one-write register file macro of the PDK
module gtm_macro_1r1w_model #(
    parameter  int DEPTH  = 32,
    parameter  int WIDTH  = 8,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_rclk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_wclk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // Write port, mask bits active high
  always_ff @(posedge i_wclk) begin
    if ($isunknown(i_we) || (i_we && $isunknown(i_waddr))) begin
      for (int index = 0; index < DEPTH; index++) begin
        mem_r[index] <= 'x;
      end
    end else if (i_we) begin
      mem_r[i_waddr] <= (mem_r[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
    end
  end

  // Read port, old data on a collision with the write port
  always_ff @(posedge i_rclk) begin
    if (i_re && !$isunknown(i_raddr)) begin
      o_rdata <= mem_r[i_raddr];
    end else begin
      o_rdata <= 'x;
    end
  end

endmodule
