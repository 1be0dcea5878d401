// Flip-flop FIFO with first-word fall-through. The head entry is on o_data
// whenever the FIFO is not empty. A push needs room even in a cycle that pops.
module gtm_fifo #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_push,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_full,
    input  logic                       i_pop,
    output logic [          WIDTH-1:0] o_data,
    output logic                       o_empty,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  if (DEPTH < 1 || WIDTH < 1) begin : g_bad_size
    $error("gtm_fifo needs DEPTH and WIDTH of at least 1");
  end

  logic [  WIDTH-1:0] mem_r      [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_nxt;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  // Storage
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // Pointers and count
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;

    if (i_push) begin
      wr_ptr_nxt = wr_ptr_r == LAST ? '0 : wr_ptr_r + 1'b1;
    end
    if (i_pop) begin
      rd_ptr_nxt = rd_ptr_r == LAST ? '0 : rd_ptr_r + 1'b1;
    end

    case ({
      i_push, i_pop
    })
      2'b10:   count_nxt = count_r + 1'b1;
      2'b01:   count_nxt = count_r - 1'b1;
      default: count_nxt = count_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // Outputs
  assign o_data  = mem_r[rd_ptr_r];
  assign o_full  = count_r == FULL;
  assign o_empty = count_r == '0;
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_push, i_pop}));

  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);

  if (DEPTH + 1 < 2 ** COUNT_W) begin : g_count_range
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL);
  end

  // The write pointer leads the read pointer by the count, modulo the depth
  int pointer_sum;

  assign pointer_sum = int'(rd_ptr_r) + int'(count_r);

  a_pointers_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(wr_ptr_r) == (pointer_sum >= DEPTH ? pointer_sum - DEPTH : pointer_sum));
`endif

endmodule
