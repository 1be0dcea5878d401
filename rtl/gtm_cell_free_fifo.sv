// Free list of indices, kept as a FIFO in a RAM with a short flop prefetch so
// that the head can be taken in the cycle it is needed. It takes one push and
// one pop per cycle. After reset the list holds every index from 0 to DEPTH-1,
// written by a walk of DEPTH cycles or, with LAZY_FILL, handed out from a
// counter before any freed index is taken from the RAM. With START_EMPTY it
// holds nothing after reset.
module gtm_cell_free_fifo #(
    parameter  int DEPTH       = 4096,
    parameter  int WIDTH       = $clog2(DEPTH),
    parameter  bit LAZY_FILL   = 1'b0,
    parameter  bit START_EMPTY = 1'b0,
    localparam int COUNT_W     = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_push,
    input logic [WIDTH-1:0] i_push_data,

    input  logic             i_pop,
    output logic [WIDTH-1:0] o_head,
    output logic             o_head_valid,

    output logic [COUNT_W-1:0] o_count,
    output logic               o_init_done
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PREFETCH = 4;
  localparam int PREFETCH_CNT_W = $clog2(PREFETCH + 1);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  if (WIDTH < ADDR_W) begin : g_bad_width
    $error("gtm_cell_free_fifo needs WIDTH of at least $clog2(DEPTH)");
  end

  if (LAZY_FILL && START_EMPTY) begin : g_bad_fill
    $error("gtm_cell_free_fifo takes LAZY_FILL or START_EMPTY, not both");
  end

  logic                      fill_r;
  logic                      fill_nxt;
  logic [       COUNT_W-1:0] fill_index_r;
  logic [       COUNT_W-1:0] fill_index_nxt;
  logic                      fresh_valid;
  logic [         WIDTH-1:0] fresh_value;

  logic [       COUNT_W-1:0] ram_count_r;
  logic [       COUNT_W-1:0] ram_count_nxt;
  logic [        ADDR_W-1:0] wr_ptr_r;
  logic [        ADDR_W-1:0] wr_ptr_nxt;
  logic [        ADDR_W-1:0] rd_ptr_r;
  logic [        ADDR_W-1:0] rd_ptr_nxt;
  logic                      read_r;
  logic                      read_issue;
  logic                      ram_we;
  logic [         WIDTH-1:0] ram_wdata;
  logic [         WIDTH-1:0] ram_rdata;
  logic                      fill_write;
  logic                      bypass;

  logic                      prefetch_push;
  logic [         WIDTH-1:0] prefetch_data;
  logic                      prefetch_pop;
  logic                      prefetch_full;
  logic                      prefetch_empty;
  logic [         WIDTH-1:0] prefetch_head;
  logic [PREFETCH_CNT_W-1:0] prefetch_count;

  logic [       COUNT_W-1:0] count_r;
  logic [       COUNT_W-1:0] count_nxt;

  // Initial contents
  if (LAZY_FILL) begin : g_lazy
    assign fill_write  = 1'b0;
    assign fresh_valid = fill_index_r != FULL_COUNT;
    assign fresh_value = WIDTH'(fill_index_r);
  end else begin : g_walk
    assign fill_write  = fill_r;
    assign fresh_valid = 1'b0;
    assign fresh_value = '0;
  end

  always_comb begin
    fill_nxt = fill_r;
    fill_index_nxt = fill_index_r;

    if (fill_write || (fresh_valid && i_pop)) begin
      fill_index_nxt = fill_index_r + 1'b1;
    end
    if (fill_write && fill_index_r == FULL_COUNT - 1'b1) begin
      fill_nxt = 1'b0;
    end
  end

  // RAM side
  assign bypass = i_push && ram_count_r == '0 && !read_r && !prefetch_full;
  assign ram_we = fill_write || (i_push && !bypass);
  assign ram_wdata = fill_write ? WIDTH'(fill_index_r) : i_push_data;
  assign read_issue = ram_count_r != '0 && (32'(prefetch_count) + 32'(read_r) < PREFETCH);

  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    ram_count_nxt = ram_count_r;

    if (ram_we) begin
      wr_ptr_nxt = wr_ptr_r == LAST_ADDR ? '0 : wr_ptr_r + 1'b1;
    end
    if (read_issue) begin
      rd_ptr_nxt = rd_ptr_r == LAST_ADDR ? '0 : rd_ptr_r + 1'b1;
    end
    case ({
      ram_we, read_issue
    })
      2'b10:   ram_count_nxt = ram_count_r + 1'b1;
      2'b01:   ram_count_nxt = ram_count_r - 1'b1;
      default: ram_count_nxt = ram_count_r;
    endcase
  end

  gtm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (read_issue),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(wr_ptr_r),
      .i_wdata(ram_wdata)
  );

  // Prefetch
  assign prefetch_push = read_r || bypass;
  assign prefetch_data = read_r ? ram_rdata : i_push_data;
  assign prefetch_pop  = i_pop && !fresh_valid;

  gtm_fifo #(
      .DEPTH(PREFETCH),
      .WIDTH(WIDTH)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (prefetch_push),
      .i_data (prefetch_data),
      .o_full (prefetch_full),
      .i_pop  (prefetch_pop),
      .o_data (prefetch_head),
      .o_empty(prefetch_empty),
      .o_count(prefetch_count)
  );

  // Total count
  always_comb begin
    count_nxt = count_r;
    if (fill_write || i_push) begin
      count_nxt = count_nxt + 1'b1;
    end
    if (i_pop) begin
      count_nxt = count_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r       <= !LAZY_FILL && !START_EMPTY;
      fill_index_r <= '0;
      ram_count_r  <= '0;
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      read_r       <= 1'b0;
      count_r      <= LAZY_FILL ? FULL_COUNT : '0;
    end else begin
      fill_r       <= fill_nxt;
      fill_index_r <= fill_index_nxt;
      ram_count_r  <= ram_count_nxt;
      wr_ptr_r     <= wr_ptr_nxt;
      rd_ptr_r     <= rd_ptr_nxt;
      read_r       <= read_issue;
      count_r      <= count_nxt;
    end
  end

  // Outputs
  assign o_head       = fresh_valid ? fresh_value : prefetch_head;
  assign o_head_valid = fresh_valid || !prefetch_empty;
  assign o_count      = count_r;
  assign o_init_done  = !fill_r;

`ifndef SYNTHESIS
  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);

  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> count_r != FULL_COUNT);

  a_no_access_while_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r |-> !i_push && !i_pop);

  // Every entry is in the RAM, on its way out of it, in the prefetch or not yet handed out
  a_count_parts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) == 32'(ram_count_r) + 32'(read_r) + 32'(prefetch_count) +
                      (fresh_valid ? DEPTH - 32'(fill_index_r) : 0));

  a_ram_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_count_r <= FULL_COUNT);

  // Shadow of the listed indices: an index is popped only while listed and
  // pushed back only while not, so none is handed out twice
  logic listed_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < DEPTH; index++) begin
        listed_r[index] <= LAZY_FILL;
      end
    end else begin
      if (fill_write) begin
        listed_r[fill_index_r[ADDR_W-1:0]] <= 1'b1;
      end
      if (i_pop) begin
        listed_r[o_head[ADDR_W-1:0]] <= 1'b0;
      end
      if (i_push) begin
        listed_r[i_push_data[ADDR_W-1:0]] <= 1'b1;
      end
    end
  end

  a_pop_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> listed_r[o_head[ADDR_W-1:0]]);

  a_push_unlisted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> !listed_r[i_push_data[ADDR_W-1:0]]);
`endif

endmodule
