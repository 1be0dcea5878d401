// Formal harness of the multicast reference counts: every chain is freed
// exactly once, after its last copy, with its shared release first
module cell_refs_formal
  import gtm_pkg::*;
(
    input logic        i_clk,
    input logic        i_issue_valid,
    input copy_issue_t i_issue,
    input logic        i_egr_done_valid,
    input copy_done_t  i_egr_done,
    input logic        i_flush_done_valid,
    input copy_done_t  i_flush_done,
    input logic        i_rel_ready,
    input logic        i_chain_ready
);

  localparam int NUM_CELLS = 4;
  localparam int CELL_IDX_W = 2;
  localparam int RETIRE_DEPTH = 32;
  localparam int EGR_DEPTH = 2;
  localparam int EGR_LEVEL = 1;
  localparam int CHAIN_DEPTH = 2;

  // Reset in the first cycle, the walk of the entry buffer done after it
  logic rst_n_r = 1'b0;
  logic init_done_r = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
    init_done_r <= rst_n_r;
  end

  logic   issue_ready;
  logic   flush_done_ready;
  logic   rel_valid;
  rel_t   rel;
  logic   chain_valid;
  chain_t chain;
  logic   hurry;

  gtm_cell_refs #(
      .NUM_CELLS  (NUM_CELLS),
      .EGR_DEPTH  (EGR_DEPTH),
      .EGR_LEVEL  (EGR_LEVEL),
      .CHAIN_DEPTH(CHAIN_DEPTH)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n_r),
      .i_init_done       (init_done_r),
      .i_issue_valid     (i_issue_valid),
      .i_issue           (i_issue),
      .o_issue_ready     (issue_ready),
      .i_egr_done_valid  (i_egr_done_valid),
      .i_egr_done        (i_egr_done),
      .i_flush_done_valid(i_flush_done_valid),
      .i_flush_done      (i_flush_done),
      .o_flush_done_ready(flush_done_ready),
      .o_rel_valid       (rel_valid),
      .o_rel             (rel),
      .i_rel_ready       (i_rel_ready),
      .o_chain_valid     (chain_valid),
      .o_chain           (chain),
      .i_chain_ready     (i_chain_ready),
      .o_hurry           (hurry)
  );

  logic issue_take;
  logic flush_take;
  logic rel_take;
  logic chain_take;

  assign issue_take = i_issue_valid && issue_ready;
  assign flush_take = i_flush_done_valid && flush_done_ready;
  assign rel_take   = rel_valid && i_rel_ready;
  assign chain_take = chain_valid && i_chain_ready;

  // Packets issued and not yet freed, and their copies not yet done
  logic    [NUM_CELLS-1:0] live_r;
  copies_t                 left_r      [NUM_CELLS];
  logic    [NUM_CELLS-1:0] released_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      live_r <= '0;
      released_r <= '0;
      for (int entry = 0; entry < NUM_CELLS; entry++) begin
        left_r[entry] <= '0;
      end
    end else begin
      if (issue_take) begin
        live_r[i_issue.first_cell[CELL_IDX_W-1:0]] <= 1'b1;
        left_r[i_issue.first_cell[CELL_IDX_W-1:0]] <= i_issue.copies;
      end
      if (i_egr_done_valid) begin
        left_r[i_egr_done.first_cell[CELL_IDX_W-1:0]] <= left_r[i_egr_done.first_cell[CELL_IDX_W-1:0]] - 1'b1;
      end
      if (flush_take) begin
        left_r[i_flush_done.first_cell[CELL_IDX_W-1:0]] <= left_r[i_flush_done.first_cell[CELL_IDX_W-1:0]] - 1'b1;
      end
      if (chain_take) begin
        live_r[chain.first_cell[CELL_IDX_W-1:0]] <= 1'b0;
      end
      if (rel_take) begin
        released_r[u_dut.retire_head.first_cell[CELL_IDX_W-1:0]] <= 1'b1;
      end
      if (chain_take) begin
        released_r[chain.first_cell[CELL_IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  // A packet is issued once per chain, with 1 to 16 copies, and a copy is
  // done only for a packet issued in an earlier cycle that has copies left
  always_comb begin
    if (rst_n_r) begin
      assume (!i_issue_valid || (i_issue.first_cell < NUM_CELLS
          && !live_r[i_issue.first_cell[CELL_IDX_W-1:0]] && i_issue.copies != '0
          && i_issue.copies <= NUM_PORTS));
      assume (!i_egr_done_valid || (i_egr_done.first_cell < NUM_CELLS
          && live_r[i_egr_done.first_cell[CELL_IDX_W-1:0]] && left_r[i_egr_done.first_cell[CELL_IDX_W-1:0]] != '0));
      assume (!i_flush_done_valid || (i_flush_done.first_cell < NUM_CELLS
          && live_r[i_flush_done.first_cell[CELL_IDX_W-1:0]]
          && left_r[i_flush_done.first_cell[CELL_IDX_W-1:0]] != '0));
    end
  end

  // Egress copies done that wait in the unit's FIFO, per packet
  localparam int EGR_PTR_W = $clog2(EGR_DEPTH);

  logic [3:0] pending[NUM_CELLS];
  logic       egr_ok;

  always_comb begin
    egr_ok = u_dut.u_egr_fifo.count_r <= EGR_LEVEL
        && u_dut.u_egr_fifo.wr_ptr_r == EGR_PTR_W'(u_dut.u_egr_fifo.rd_ptr_r
        + EGR_PTR_W'(u_dut.u_egr_fifo.count_r));
    for (int entry = 0; entry < NUM_CELLS; entry++) begin
      pending[entry] = '0;
    end
    for (int index = 0; index < EGR_DEPTH; index++) begin
      if (4'(EGR_PTR_W'(EGR_PTR_W'(index) - u_dut.u_egr_fifo.rd_ptr_r)) < u_dut.u_egr_fifo.count_r) begin
        egr_ok = egr_ok && u_dut.u_egr_fifo.mem_r[index][CELL_W-1:0] < NUM_CELLS;
        for (int entry = 0; entry < NUM_CELLS; entry++) begin
          if (u_dut.u_egr_fifo.mem_r[index][CELL_IDX_W-1:0] == CELL_IDX_W'(entry)) begin
            pending[entry] = pending[entry] + 1'b1;
          end
        end
      end
    end
  end

  // Count RAMs as one array over the cells, bank in the low bits
  copies_t ram_count[NUM_CELLS];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    for (genvar row = 0; row < NUM_CELLS / NUM_BANKS; row++) begin : g_row
      assign ram_count[row*NUM_BANKS+bank] = u_dut.g_left_bank[bank].u_left_ram.g_array.mem_r[row];
    end
  end

  // The count of every live packet as the pipeline holds it: the RAM, or
  // the forwarded count that S1 takes one off, with the copies still waiting
  // in the FIFO on top
  logic [CELL_IDX_W-1:0] issue_cell;
  logic [CELL_IDX_W-1:0] done_cell;
  copies_t               left_now;
  logic                  counts_ok;

  assign issue_cell = u_dut.s1_issue_data_r.first_cell[CELL_IDX_W-1:0];
  assign done_cell = u_dut.s1_done_data_r.first_cell[CELL_IDX_W-1:0];
  assign left_now = u_dut.left_now;

  always_comb begin
    counts_ok = egr_ok
        && !(u_dut.s1_issue_r && u_dut.s1_done_r && issue_cell == done_cell)
        && (!u_dut.s1_issue_r || (u_dut.s1_issue_data_r.first_cell < NUM_CELLS
        && live_r[issue_cell]
        && 5'(left_r[issue_cell]) + 5'(pending[issue_cell]) == 5'(u_dut.s1_issue_data_r.copies)))
        && (!u_dut.s1_done_r || (u_dut.s1_done_data_r.first_cell < NUM_CELLS
        && live_r[done_cell] && left_now == ram_count[done_cell]
        && 5'(left_now) == 5'(left_r[done_cell]) + 5'(pending[done_cell]) + 5'd1))
        && (!u_dut.last_we_r || ram_count[u_dut.last_waddr_r] == u_dut.last_wdata_r)
        && (!u_dut.last_issue_r || ram_count[u_dut.last_issue_addr_r] == u_dut.last_issue_copies_r);
    for (int entry = 0; entry < NUM_CELLS; entry++) begin
      counts_ok = counts_ok && left_r[entry] <= NUM_PORTS
          && (live_r[entry] || (left_r[entry] == '0 && pending[entry] == '0));
      if (live_r[entry] && !(u_dut.s1_issue_r && issue_cell == CELL_IDX_W'(entry))
          && !(u_dut.s1_done_r && done_cell == CELL_IDX_W'(entry))) begin
        counts_ok = counts_ok && 5'(ram_count[entry]) == 5'(left_r[entry]) + 5'(pending[entry]);
      end
    end
  end

  // Every live packet with no copy left is in the retire FIFO or, released,
  // in the chain FIFO once, or enters the retire FIFO now
  localparam int RETIRE_PTR_W = $clog2(RETIRE_DEPTH);
  localparam int CHAIN_PTR_W = $clog2(CHAIN_DEPTH);

  logic [5:0] queued      [NUM_CELLS];
  logic [5:0] chained     [NUM_CELLS];
  logic       retired_ok;
  chain_t     chain_entry;

  always_comb begin
    retired_ok = u_dut.u_retire_fifo.count_r <= NUM_CELLS
        && u_dut.u_retire_fifo.wr_ptr_r == RETIRE_PTR_W'(u_dut.u_retire_fifo.rd_ptr_r
        + RETIRE_PTR_W'(u_dut.u_retire_fifo.count_r))
        && u_dut.u_chain_fifo.count_r <= CHAIN_DEPTH
        && u_dut.u_chain_fifo.wr_ptr_r == CHAIN_PTR_W'(u_dut.u_chain_fifo.rd_ptr_r
        + CHAIN_PTR_W'(u_dut.u_chain_fifo.count_r));
    chain_entry = '0;
    for (int entry = 0; entry < NUM_CELLS; entry++) begin
      queued[entry]  = '0;
      chained[entry] = '0;
    end
    for (int index = 0; index < RETIRE_DEPTH; index++) begin
      if (6'(RETIRE_PTR_W'(RETIRE_PTR_W'(index) - u_dut.u_retire_fifo.rd_ptr_r))
          < u_dut.u_retire_fifo.count_r) begin
        retired_ok = retired_ok && u_dut.u_retire_fifo.mem_r[index][CELL_W-1:0] < NUM_CELLS;
        for (int entry = 0; entry < NUM_CELLS; entry++) begin
          if (u_dut.u_retire_fifo.mem_r[index][CELL_IDX_W-1:0] == CELL_IDX_W'(entry)) begin
            queued[entry] = queued[entry] + 1'b1;
          end
        end
      end
    end
    for (int index = 0; index < CHAIN_DEPTH; index++) begin
      if (6'(CHAIN_PTR_W'(CHAIN_PTR_W'(index) - u_dut.u_chain_fifo.rd_ptr_r))
          < u_dut.u_chain_fifo.count_r) begin
        chain_entry = chain_t'(u_dut.u_chain_fifo.mem_r[index]);
        retired_ok = retired_ok && chain_entry.first_cell < NUM_CELLS;
        for (int entry = 0; entry < NUM_CELLS; entry++) begin
          if (chain_entry.first_cell[CELL_IDX_W-1:0] == CELL_IDX_W'(entry)) begin
            chained[entry] = chained[entry] + 1'b1;
          end
        end
      end
    end
    for (int entry = 0; entry < NUM_CELLS; entry++) begin
      retired_ok = retired_ok && queued[entry] + chained[entry]
          + 6'(u_dut.s1_done_r && done_cell == CELL_IDX_W'(entry) && left_now == copies_t'(1))
          == 6'(live_r[entry] && left_r[entry] == '0 && pending[entry] == '0)
          && chained[entry] == 6'(released_r[entry]);
    end
  end

  always_comb begin
    if (rst_n_r) begin
      // A chain is freed once, and only after its last copy
      a_chain_after_copies : assert (!chain_valid || (chain.first_cell < NUM_CELLS
          && live_r[chain.first_cell[CELL_IDX_W-1:0]] && left_r[chain.first_cell[CELL_IDX_W-1:0]] == '0));

      // Its shared release goes first, once
      a_release_first : assert (!chain_take || released_r[chain.first_cell[CELL_IDX_W-1:0]]);
      a_release_once : assert (!rel_take || !released_r[u_dut.retire_head.first_cell[CELL_IDX_W-1:0]]);

      // No packet with every copy done is lost, and none is queued twice
      a_retired_queued : assert (retired_ok);

      // The counts and their forwarding hold every copy not yet done
      a_counts : assert (counts_ok);
    end
  end

endmodule
