// Formal harness of the free list: no index handed out twice, none lost
module free_fifo_formal #(
    parameter bit LAZY_FILL   = 1'b0,
    parameter bit START_EMPTY = 1'b0
) (
    input logic       i_clk,
    input logic       i_push,
    input logic [2:0] i_push_data,
    input logic       i_pop
);

  localparam int DEPTH = 8;
  localparam int WIDTH = 3;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int SUM_W = COUNT_W + 1;

  // Reset in the first cycle only
  logic rst_n_r = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
  end

  logic [WIDTH-1:0] head;
  logic head_valid;
  logic [COUNT_W-1:0] count;
  logic init_done;

  gtm_cell_free_fifo #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .LAZY_FILL  (LAZY_FILL),
      .START_EMPTY(START_EMPTY)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n_r),
      .i_push      (i_push),
      .i_push_data (i_push_data),
      .i_pop       (i_pop),
      .o_head      (head),
      .o_head_valid(head_valid),
      .o_count     (count),
      .o_init_done (init_done)
  );

  // Indices the user holds: every one after reset of an empty list, none otherwise
  logic [DEPTH-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      held_r <= START_EMPTY ? '1 : '0;
    end else begin
      if (i_pop) begin
        held_r[head] <= 1'b1;
      end
      if (i_push) begin
        held_r[i_push_data] <= 1'b0;
      end
    end
  end

  // Copies of every index in the RAM, in the read, in the prefetch, or still
  // to be written by the walk or handed out by the lazy fill. Counting them
  // for every index at once keeps the invariant inductive.
  localparam int PREFETCH = 4;

  logic [3:0] copies[DEPTH];

  always_comb begin
    for (int value = 0; value < DEPTH; value++) begin
      copies[value] = '0;
      for (int index = 0; index < DEPTH; index++) begin
        if (COUNT_W'(WIDTH'(WIDTH'(index) - u_dut.rd_ptr_r)) < u_dut.ram_count_r
            && u_dut.u_ram.g_array.mem_r[index] == WIDTH'(value)) begin
          copies[value] = copies[value] + 1'b1;
        end
      end
      if (u_dut.read_r && u_dut.u_ram.g_array.rdata_r == WIDTH'(value)) begin
        copies[value] = copies[value] + 1'b1;
      end
      for (int index = 0; index < PREFETCH; index++) begin
        if (3'(2'(2'(index) - u_dut.u_prefetch.rd_ptr_r)) < u_dut.u_prefetch.count_r
            && u_dut.u_prefetch.mem_r[index] == WIDTH'(value)) begin
          copies[value] = copies[value] + 1'b1;
        end
      end
      if ((u_dut.fill_r || (LAZY_FILL && u_dut.fresh_valid))
          && COUNT_W'(value) >= u_dut.fill_index_r) begin
        copies[value] = copies[value] + 1'b1;
      end
    end
  end

  logic one_copy;

  always_comb begin
    one_copy = 1'b1;
    for (int value = 0; value < DEPTH; value++) begin
      one_copy = one_copy && copies[value] == (held_r[value] ? 4'd0 : 4'd1);
    end
  end

  // Cycles without a pop while the list holds something
  logic [1:0] waiting_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r || i_pop || count == '0 || !init_done) begin
      waiting_r <= '0;
    end else if (waiting_r != 2'd3) begin
      waiting_r <= waiting_r + 1'b1;
    end
  end

  // The user pushes only what it holds, pops only a valid head, and waits
  // for the walk
  always_comb begin
    if (rst_n_r) begin
      assume (!i_pop || head_valid);
      assume (!i_push || held_r[i_push_data]);
      assume (init_done || (!i_push && !i_pop));
    end
  end

  always_comb begin
    if (rst_n_r) begin
      // Every index is in the list exactly once unless the user holds it
      a_one_copy : assert (one_copy);

      // So a popped index is never held
      a_pop_listed : assert (!i_pop || !held_r[head]);

      // Every entry of the count is a copy of some index
      a_count_parts : assert (SUM_W'(count) == SUM_W'(u_dut.ram_count_r) + SUM_W'(u_dut.read_r)
          + SUM_W'(u_dut.u_prefetch.count_r) + (LAZY_FILL && u_dut.fresh_valid
          ? SUM_W'(DEPTH) - SUM_W'(u_dut.fill_index_r) : SUM_W'(0)));

      // Pointers, counts and the walk agree
      a_ram_pointers : assert (u_dut.wr_ptr_r == WIDTH'(u_dut.rd_ptr_r + WIDTH'(u_dut.ram_count_r)));
      a_ram_range : assert (u_dut.ram_count_r <= DEPTH);
      a_prefetch_pointers : assert (u_dut.u_prefetch.wr_ptr_r
          == 2'(u_dut.u_prefetch.rd_ptr_r + 2'(u_dut.u_prefetch.count_r)));
      a_prefetch_range : assert (SUM_W'(u_dut.u_prefetch.count_r) + SUM_W'(u_dut.read_r)
          <= SUM_W'(PREFETCH));
      a_fill_range : assert (u_dut.fill_index_r <= DEPTH
          && (!u_dut.fill_r || u_dut.fill_index_r < DEPTH));
      a_walk : assert (!u_dut.fill_r || (u_dut.wr_ptr_r == WIDTH'(u_dut.fill_index_r)
          && count == u_dut.fill_index_r));
      a_walk_done : assert (LAZY_FILL || u_dut.fill_r || START_EMPTY
          || u_dut.fill_index_r == DEPTH);

      // The head shows within two cycles of the list holding something, with
      // a read on its way after one
      a_head_coming : assert (waiting_r == 2'd0 || head_valid || u_dut.read_r);
      a_head_shows : assert (waiting_r < 2'd2 || head_valid);
    end
  end

endmodule
