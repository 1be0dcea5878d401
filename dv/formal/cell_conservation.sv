// Formal harness of cell conservation across the cell buffer, its free engine
// and the multicast reference counts
module cell_conservation_formal
  import gtm_pkg::*;
#(
    parameter int NUM_CELLS = 8
) (
    input logic        i_clk,
    input logic        i_cw_valid,
    input cell_wr_t    i_cw,
    input logic        i_rd_bank_nxt_valid,
    input bank_t       i_rd_bank_nxt,
    input logic        i_rd_valid,
    input cell_t       i_rd_cell,
    input logic        i_free_valid,
    input cell_t       i_free_cell,
    input logic        i_chain_valid,
    input chain_t      i_chain,
    input logic        i_issue_valid,
    input copy_issue_t i_issue,
    input logic        i_egr_done_valid,
    input copy_done_t  i_egr_done,
    input logic        i_flush_done_valid,
    input copy_done_t  i_flush_done,
    input logic        i_rel_ready
);

  localparam int INDEX_W = $clog2(NUM_CELLS);
  localparam int COUNT_W = INDEX_W + 1;

  typedef logic [INDEX_W-1:0] index_t;

  // Reset in the first cycle only
  logic rst_n_r = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
  end

  logic      cw_ready;
  cell_t     cw_cell;
  logic      rd_stall_nxt;
  data_t     rd_data;
  cell_t     rd_next;
  logic      chain_ready;
  logic      issue_ready;
  logic      flush_done_ready;
  logic      rel_valid;
  rel_t      rel;
  logic      egr_hold;
  cell_cnt_t free_cells;
  logic      init_done;

  gtm_cell_buffer #(
      .NUM_CELLS(NUM_CELLS)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n_r),
      .i_cw_valid         (i_cw_valid),
      .i_cw               (i_cw),
      .o_cw_ready         (cw_ready),
      .o_cw_cell          (cw_cell),
      .i_rd_bank_nxt_valid(i_rd_bank_nxt_valid),
      .i_rd_bank_nxt      (i_rd_bank_nxt),
      .i_rd_valid         (i_rd_valid),
      .i_rd_cell          (i_rd_cell),
      .o_rd_stall_nxt     (rd_stall_nxt),
      .o_rd_data          (rd_data),
      .o_rd_next          (rd_next),
      .i_free_valid       (i_free_valid),
      .i_free_cell        (i_free_cell),
      .i_chain_valid      (i_chain_valid),
      .i_chain            (i_chain),
      .o_chain_ready      (chain_ready),
      .i_issue_valid      (i_issue_valid),
      .i_issue            (i_issue),
      .o_issue_ready      (issue_ready),
      .i_egr_done_valid   (i_egr_done_valid),
      .i_egr_done         (i_egr_done),
      .i_flush_done_valid (i_flush_done_valid),
      .i_flush_done       (i_flush_done),
      .o_flush_done_ready (flush_done_ready),
      .o_rel_valid        (rel_valid),
      .o_rel              (rel),
      .i_rel_ready        (i_rel_ready),
      .o_egr_hold         (egr_hold),
      .o_free_cells       (free_cells),
      .o_init_done        (init_done)
  );

  logic   cw_fire;
  logic   chain_take;
  logic   issue_take;
  logic   flush_take;
  logic   engine_push;
  index_t new_cell;
  index_t walk_cell;

  assign cw_fire = i_cw_valid && cw_ready;
  assign chain_take = i_chain_valid && chain_ready;
  assign issue_take = i_issue_valid && issue_ready;
  assign flush_take = i_flush_done_valid && flush_done_ready;
  assign engine_push = u_dut.engine_push;
  assign new_cell = index_t'(cw_cell);
  assign walk_cell = index_t'(u_dut.walk_cell_r);

  // Cells the user holds, and the cells of the packet that starts at each
  // first cell. A packet is closed by its last cell or by the first cell of
  // the next one (a packet dropped partway). Its cells are freed one by one by
  // the egress, or by the engine once its chain is given to the engine or its
  // last copy is done.
  logic       [NUM_CELLS-1:0] held_r;
  logic       [NUM_CELLS-1:0] members_r    [NUM_CELLS];
  index_t                     packet_r     [NUM_CELLS];
  pkt_cells_t                 cells_r      [NUM_CELLS];
  copies_t                    left_r       [NUM_CELLS];
  logic       [NUM_CELLS-1:0] closed_r;
  logic       [NUM_CELLS-1:0] intact_r;
  logic       [NUM_CELLS-1:0] given_r;
  logic       [NUM_CELLS-1:0] issued_r;
  logic       [NUM_CELLS-1:0] free_ok_r;
  logic       [NUM_CELLS-1:0] free_ok_nxt;
  logic                       open_r;
  index_t                     open_first_r;

  always_comb begin
    free_ok_nxt = free_ok_r;
    if (chain_take) begin
      free_ok_nxt = free_ok_nxt | members_r[index_t'(i_chain.first_cell)];
    end
    if (i_egr_done_valid && left_r[index_t'(i_egr_done.first_cell)] == copies_t'(1)) begin
      free_ok_nxt = free_ok_nxt | members_r[index_t'(i_egr_done.first_cell)];
    end
    if (flush_take && left_r[index_t'(i_flush_done.first_cell)] == copies_t'(1)) begin
      free_ok_nxt = free_ok_nxt | members_r[index_t'(i_flush_done.first_cell)];
    end
    if (cw_fire) begin
      free_ok_nxt[new_cell] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      held_r    <= '0;
      closed_r  <= '0;
      intact_r  <= '0;
      given_r   <= '0;
      issued_r  <= '0;
      free_ok_r <= '0;
      open_r    <= 1'b0;
    end else begin
      free_ok_r <= free_ok_nxt;
      if (cw_fire) begin
        held_r[new_cell] <= 1'b1;
        if (i_cw.first) begin
          members_r[new_cell] <= NUM_CELLS'(1) << new_cell;
          packet_r[new_cell]  <= new_cell;
          cells_r[new_cell]   <= pkt_cells_t'(1);
          closed_r[new_cell]  <= i_cw.last;
          intact_r[new_cell]  <= 1'b1;
          given_r[new_cell]   <= 1'b0;
          issued_r[new_cell]  <= 1'b0;
          open_first_r        <= new_cell;
          if (open_r) begin
            closed_r[open_first_r] <= 1'b1;
          end
        end else begin
          members_r[open_first_r] <= members_r[open_first_r] | (NUM_CELLS'(1) << new_cell);
          packet_r[new_cell] <= open_first_r;
          cells_r[open_first_r] <= cells_r[open_first_r] + 1'b1;
          closed_r[open_first_r] <= i_cw.last;
        end
        open_r <= !i_cw.last;
      end
      if (i_free_valid) begin
        held_r[index_t'(i_free_cell)] <= 1'b0;
        intact_r[packet_r[index_t'(i_free_cell)]] <= 1'b0;
      end
      if (engine_push) begin
        held_r[walk_cell] <= 1'b0;
      end
      if (chain_take) begin
        given_r[index_t'(i_chain.first_cell)] <= 1'b1;
      end
      if (issue_take) begin
        given_r[index_t'(i_issue.first_cell)]  <= 1'b1;
        issued_r[index_t'(i_issue.first_cell)] <= 1'b1;
        left_r[index_t'(i_issue.first_cell)]   <= i_issue.copies;
      end
      if (i_egr_done_valid) begin
        left_r[index_t'(i_egr_done.first_cell)] <= left_r[index_t'(i_egr_done.first_cell)] - 1'b1;
      end
      if (flush_take) begin
        left_r[index_t'(i_flush_done.first_cell)]
            <= left_r[index_t'(i_flush_done.first_cell)] - 1'b1;
      end
    end
  end

  // A whole closed packet, not yet given to the engine or the counts, with
  // none of its cells freed
  function automatic logic whole(cell_t first);
    return 32'(first) < NUM_CELLS && held_r[index_t'(first)]
        && packet_r[index_t'(first)] == index_t'(first) && closed_r[index_t'(first)]
        && intact_r[index_t'(first)] && !given_r[index_t'(first)];
  endfunction

  function automatic logic copy_ok(copy_done_t done);
    return 32'(done.first_cell) < NUM_CELLS && issued_r[index_t'(done.first_cell)]
        && left_r[index_t'(done.first_cell)] != '0
        && done.cells == cells_r[index_t'(done.first_cell)];
  endfunction

  // Ingress, egress and queue manager rules, as the buffer's own assertions
  // and the reference counts' harness state them
  always_comb begin
    if (rst_n_r) begin
      assume (!i_cw_valid || i_cw.first || open_r);
      assume (!i_free_valid || (32'(i_free_cell) < NUM_CELLS && held_r[index_t'(i_free_cell)]
          && !free_ok_r[index_t'(i_free_cell)] && closed_r[packet_r[index_t'(i_free_cell)]]
          && !given_r[packet_r[index_t'(i_free_cell)]]));
      assume (!i_chain_valid || (whole(i_chain.first_cell)
          && i_chain.cells == cells_r[index_t'(i_chain.first_cell)]));
      assume (!i_issue_valid || (whole(i_issue.first_cell) && i_issue.copies != '0
          && i_issue.copies <= NUM_PORTS));
      assume (!(i_free_valid && i_chain_valid
          && packet_r[index_t'(i_free_cell)] == index_t'(i_chain.first_cell)));
      assume (!(i_free_valid && i_issue_valid
          && packet_r[index_t'(i_free_cell)] == index_t'(i_issue.first_cell)));
      assume (!(i_chain_valid && i_issue_valid && i_chain.first_cell == i_issue.first_cell));
      assume (!i_egr_done_valid || copy_ok(i_egr_done));
      assume (!i_flush_done_valid || copy_ok(i_flush_done));
      assume (!(issue_take && (i_egr_done_valid || flush_take)));
      assume (init_done || (!i_free_valid && !i_rd_valid && !i_chain_valid && !i_issue_valid
          && !i_egr_done_valid && !i_flush_done_valid));
      assume (!i_rd_valid || (u_dut.rd_announced_r && cell_bank(i_rd_cell) == u_dut.rd_bank_r
          && !u_dut.stall_prev_r && 32'(i_rd_cell) < NUM_CELLS));
    end
  end

  logic [COUNT_W:0] held_count;

  always_comb begin
    held_count = '0;
    for (int index = 0; index < NUM_CELLS; index++) begin
      held_count = held_count + (COUNT_W + 1)'(held_r[index]);
    end
  end

  // Nothing in the engine's chain FIFO, walk or the reference counts' pipeline
  logic idle;

  assign idle = u_dut.chain_fifo_empty && !u_dut.walk_active_r && !u_dut.refs_chain_valid
      && u_dut.u_refs.retire_empty && !u_dut.u_refs.s1_done_r && !u_dut.u_refs.s1_issue_r;

  always_comb begin
    if (rst_n_r) begin
      // No cell is handed out twice
      a_alloc_free_cell : assert (!cw_fire || (32'(cw_cell) < NUM_CELLS && !held_r[new_cell]));

      // The engine frees only cells of the chains given to it, once
      a_engine_frees_given : assert (!engine_push || (32'(u_dut.walk_cell_r) < NUM_CELLS
          && held_r[walk_cell] && free_ok_r[walk_cell]));

      // Free and held cells add up to the total, and the free count to the lists
      a_conserved : assert (!init_done || 32'(free_cells) + 32'(held_count) == NUM_CELLS);
      // Every cell given to the engine is free again once the block is idle
      a_idle_all_freed : assert (!idle || (held_r & free_ok_r) == '0);

      a_count_lists : assert (!init_done || 32'(free_cells) == 32'(u_dut.free_count[0])
          + 32'(u_dut.free_count[1]) + 32'(u_dut.free_count[2]) + 32'(u_dut.free_count[3]));
    end
  end

endmodule
