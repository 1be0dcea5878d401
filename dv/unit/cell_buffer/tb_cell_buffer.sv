// Cell buffer alone: packets written, read back in order or handed to the free
// engine as chains, with every cell checked and every cell free at the end.
module tb_cell_buffer;
  import gtm_pkg::*;

  localparam int NUM_CELLS = 512;
  localparam int CYCLES = 40000;
  localparam int DRAIN_CYCLES = 20000;
  localparam int MAX_PACKET = 12;
  localparam int SLOTS = 64;
  localparam int MIN_READS = 5000;
  localparam int MIN_WALKED = 2000;

  logic clk;
  logic rst_n;
  int cycle;

  // Ports of the buffer
  logic cw_valid;
  cell_wr_t cw;
  logic cw_ready;
  cell_t cw_cell;
  logic rd_bank_nxt_valid;
  bank_t rd_bank_nxt;
  logic rd_valid;
  cell_t rd_cell;
  logic rd_stall_nxt;
  data_t rd_data;
  cell_t rd_next;
  logic free_valid;
  cell_t free_cell;
  logic chain_valid;
  chain_t chain;
  logic chain_ready;
  cell_cnt_t free_cells;
  logic init_done;

  gtm_cell_buffer #(
      .NUM_CELLS(NUM_CELLS)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cw_valid         (cw_valid),
      .i_cw               (cw),
      .o_cw_ready         (cw_ready),
      .o_cw_cell          (cw_cell),
      .i_rd_bank_nxt_valid(rd_bank_nxt_valid),
      .i_rd_bank_nxt      (rd_bank_nxt),
      .i_rd_valid         (rd_valid),
      .i_rd_cell          (rd_cell),
      .o_rd_stall_nxt     (rd_stall_nxt),
      .o_rd_data          (rd_data),
      .o_rd_next          (rd_next),
      .i_free_valid       (free_valid),
      .i_free_cell        (free_cell),
      .i_chain_valid      (chain_valid),
      .i_chain            (chain),
      .o_chain_ready      (chain_ready),
      .i_issue_valid      (1'b0),
      .i_issue            ('0),
      .o_issue_ready      (),
      .i_egr_done_valid   (1'b0),
      .i_egr_done         ('0),
      .i_flush_done_valid (1'b0),
      .i_flush_done       ('0),
      .o_flush_done_ready (),
      .o_rel_valid        (),
      .o_rel              (),
      .i_rel_ready        (1'b1),
      .o_egr_hold         (),
      .o_free_cells       (free_cells),
      .o_init_done        (init_done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Model: data of every written cell and the cells of each finished packet
  data_t  written     [NUM_CELLS];
  cell_t  packet_cell [SLOTS][MAX_PACKET];
  int     packet_len  [SLOTS];
  int     done_slots  [$];
  int     free_slots  [$];
  int     errors;
  int     reads;
  int     walked;
  int     chains;

  function automatic data_t random_data();
    data_t data;
    for (int word = 0; word < DATA_W / 32; word++) begin
      data[word*32+:32] = $urandom;
    end
    return data;
  endfunction

  // Writer state
  int write_slot;
  int write_len;
  int write_index;

  // Reader state: the packet being read, the read it wants next, the read in
  // flight and its check. The announcement is withdrawn while the buffer
  // claims the next cycle for its free engine, and the read waits.
  int read_slot;
  int read_index;
  logic want;
  cell_t want_cell;
  logic want_last;
  cell_t want_next;
  logic issue;
  logic issued_last;
  cell_t issued_next;
  logic check_valid;
  cell_t check_cell;
  logic check_last;
  cell_t check_next;

  assign rd_bank_nxt_valid = want && !rd_stall_nxt;
  assign rd_bank_nxt = cell_bank(want_cell);

  // Drain end
  logic stop_writes;
  int idle_cycles;

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    reads = 0;
    walked = 0;
    chains = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      free_slots.push_back(slot);
    end
    cw_valid = 1'b0;
    cw = '0;
    rd_valid = 1'b0;
    rd_cell = '0;
    free_valid = 1'b0;
    free_cell = '0;
    chain_valid = 1'b0;
    chain = '0;
    write_slot = -1;
    read_slot = -1;
    want = 1'b0;
    want_cell = '0;
    check_valid = 1'b0;
    stop_writes = 1'b0;
    idle_cycles = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (rst_n && init_done) begin
      // Write that was accepted
      if (cw_valid && cw_ready) begin
        written[cw_cell] = cw.data;
        packet_cell[write_slot][write_index] = cw_cell;
        write_index = write_index + 1;
        if (cw.last) begin
          done_slots.push_back(write_slot);
          write_slot = -1;
        end
      end

      // Chain that was accepted
      if (chain_valid && chain_ready) begin
        walked = walked + int'(chain.cells);
        chains = chains + 1;
        chain_valid <= 1'b0;
      end

      // Read data of the read issued in the cycle before
      free_valid <= 1'b0;
      if (check_valid) begin
        reads = reads + 1;
        if (rd_data !== written[check_cell]) begin
          errors = errors + 1;
          $error("cell %0d: read data differs from the data written", check_cell);
        end
        if (!check_last && rd_next !== check_next) begin
          errors = errors + 1;
          $error("cell %0d: next cell %0d, expected %0d", check_cell, rd_next, check_next);
        end
        free_valid <= 1'b1;
        free_cell  <= check_cell;
      end

      // Read issued in the cycle that ended, and the one announced in it
      check_valid = rd_valid;
      check_cell = rd_cell;
      check_last = issued_last;
      check_next = issued_next;
      issue = want && !rd_stall_nxt;
      rd_valid <= issue;
      rd_cell <= want_cell;
      issued_last = want_last;
      issued_next = want_next;
      if (issue) begin
        read_index = read_index + 1;
        if (want_last) begin
          free_slots.push_back(read_slot);
          read_slot = -1;
        end
      end

      // Next packet to read or to hand to the engine
      if (read_slot < 0 && done_slots.size() > 0 && !chain_valid) begin
        int slot;
        slot = done_slots.pop_front();
        if ($urandom_range(0, 9) < 3) begin
          chain_valid <= 1'b1;
          chain <= '{first_cell: packet_cell[slot][0], cells: pkt_cells_t'(packet_len[slot])};
          free_slots.push_back(slot);
        end else begin
          read_slot  = slot;
          read_index = 0;
        end
      end

      // Next read wanted
      want <= 1'b0;
      if (read_slot >= 0 && $urandom_range(0, 9) < 9) begin
        logic last;
        last = read_index == packet_len[read_slot] - 1;
        want      <= 1'b1;
        want_cell <= packet_cell[read_slot][read_index];
        want_last <= last;
        want_next <= last ? '0 : packet_cell[read_slot][read_index+1];
      end

      // Next write
      if (cw_valid && cw_ready || !cw_valid) begin
        cw_valid <= 1'b0;
        if (write_slot < 0 && !stop_writes && free_slots.size() > 0) begin
          write_slot = free_slots.pop_front();
          write_len = $urandom_range(1, MAX_PACKET);
          packet_len[write_slot] = write_len;
          write_index = 0;
        end
        if (write_slot >= 0 && $urandom_range(0, 9) < 8) begin
          cw_valid <= 1'b1;
          cw <= '{data: random_data(), first: write_index == 0, last: write_index == write_len - 1};
        end
      end
    end

    // End: stop writing, let everything drain, then every cell must be free
    if (cycle == CYCLES) begin
      stop_writes = 1'b1;
    end
    if (stop_writes && write_slot < 0 && read_slot < 0 && done_slots.size() == 0 && !chain_valid
        && !cw_valid && free_cells == cell_cnt_t'(NUM_CELLS)) begin
      idle_cycles = idle_cycles + 1;
    end
    if (idle_cycles == 10) begin
      $display("cell buffer: %0d cells read, %0d cells in %0d chains walked", reads, walked, chains);
      if (reads < MIN_READS || walked < MIN_WALKED) begin
        errors = errors + 1;
        $error("too little traffic: %0d reads, %0d walked cells", reads, walked);
      end
      if (errors == 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED");
      end
      $finish;
    end
    if (cycle == CYCLES + DRAIN_CYCLES) begin
      $display("TEST FAILED: no drain within %0d cycles, %0d cells free of %0d", DRAIN_CYCLES,
               free_cells, NUM_CELLS);
      $finish;
    end
  end

endmodule
