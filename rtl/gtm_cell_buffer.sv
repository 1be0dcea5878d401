// Packet buffer of NUM_CELLS cells in four single-port banks, with a free list
// per bank and one next-cell link RAM. A cell write takes the head of the
// freest bank other than the one the egress reads in that cycle and links it
// behind the previous cell of its packet. The free engine walks returned
// chains on the link read port in the cycles the egress leaves idle, and
// forces one such cycle when it has waited too long. Each bank keeps a second
// free list for the engine, so a walked cell never waits for a push port.
module gtm_cell_buffer
  import gtm_pkg::*;
#(
    parameter int NUM_CELLS = 16384
) (
    input logic i_clk,
    input logic i_rst_n,

    // Cell writes from ingress
    input  logic     i_cw_valid,
    input  cell_wr_t i_cw,
    output logic     o_cw_ready,
    output cell_t    o_cw_cell,

    // Egress reads: bank announced one cycle ahead, data and next cell one cycle after
    input  logic  i_rd_bank_nxt_valid,
    input  bank_t i_rd_bank_nxt,
    input  logic  i_rd_valid,
    input  cell_t i_rd_cell,
    output logic  o_rd_stall_nxt,
    output data_t o_rd_data,
    output cell_t o_rd_next,

    // Single cells freed as their beats leave
    input logic  i_free_valid,
    input cell_t i_free_cell,

    // Whole chains for the free engine
    input  logic   i_chain_valid,
    input  chain_t i_chain,
    output logic   o_chain_ready,

    // Multicast reference counts and the shared releases of retired packets
    input  logic        i_issue_valid,
    input  copy_issue_t i_issue,
    output logic        o_issue_ready,
    input  logic        i_egr_done_valid,
    input  copy_done_t  i_egr_done,
    input  logic        i_flush_done_valid,
    input  copy_done_t  i_flush_done,
    output logic        o_flush_done_ready,
    output logic        o_rel_valid,
    output rel_t        o_rel,
    input  logic        i_rel_ready,
    output logic        o_egr_hold,

    output cell_cnt_t o_free_cells,
    output logic      o_init_done
);

  localparam int BANK_CELLS = NUM_CELLS / NUM_BANKS;
  localparam int ROW_W = $clog2(BANK_CELLS);
  localparam int CELL_ADDR_W = $clog2(NUM_CELLS);
  localparam int BANK_CNT_W = $clog2(BANK_CELLS + 1);
  localparam int CHAIN_FIFO_DEPTH = 4;

  // The engine is given a cycle on the link read port at least once in this many
  localparam int ENGINE_SLOT_PERIOD = 16;
  localparam int STARVE_W = $clog2(ENGINE_SLOT_PERIOD);

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [CELL_ADDR_W-1:0] cell_addr_t;
  typedef logic [BANK_CNT_W-1:0] bank_cnt_t;

  if (NUM_CELLS % NUM_BANKS != 0 || NUM_CELLS > MAX_CELLS || BANK_CELLS != 2 ** ROW_W)
  begin : g_bad_size
    $error("gtm_cell_buffer needs NUM_CELLS a power of two of at most MAX_CELLS");
  end

  // A reduced build uses only the low bits of cell numbers, whose upper bits
  // are zero there.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cell_addr_t cell_addr(cell_t cell_num);
    return cell_addr_t'(cell_num);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic row_t cell_row(cell_t cell_num);
    return row_t'(cell_num >> BANK_W);
  endfunction

  function automatic cell_t make_cell(row_t row, bank_t bank);
    return cell_t'({row, bank});
  endfunction

  function automatic logic [NUM_BANKS-1:0][NUM_BANKS-1:0] bank_order();
    logic [NUM_BANKS-1:0][NUM_BANKS-1:0] order;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int other = 0; other < NUM_BANKS; other++) begin
        order[bank][other] = bank < other;
      end
    end
    return order;
  endfunction

  // Read announcement
  logic                      rd_announced_r;
  bank_t                     rd_bank_r;
  bank_t                     rd_issued_bank_r;

  // Free lists
  logic      [NUM_BANKS-1:0] free_push;
  row_t      [NUM_BANKS-1:0] free_push_row;
  logic      [NUM_BANKS-1:0] engine_push_bank;
  row_t      [NUM_BANKS-1:0] free_head;
  logic      [NUM_BANKS-1:0] free_head_valid;
  bank_cnt_t [NUM_BANKS-1:0] free_count;
  logic      [NUM_BANKS-1:0] free_init_done;

  // Write steering
  localparam logic [NUM_BANKS-1:0][NUM_BANKS-1:0] BANK_ORDER = bank_order();

  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] freer_r;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] freer_nxt;
  logic [NUM_BANKS-1:0] write_eligible;
  logic [NUM_BANKS-1:0] write_pick;
  bank_t write_bank;
  logic cw_fire;
  cell_t new_cell;
  logic init_done_r;

  // Packet linking
  logic packet_open_r;
  logic packet_open_nxt;
  cell_t prev_cell_r;
  logic link_we;

  // Link read port
  logic link_re;
  cell_t link_raddr;
  cell_t link_rdata;

  // Free engine
  logic chain_fifo_full;
  logic [$clog2(CHAIN_FIFO_DEPTH+1)-1:0] chain_fifo_count;
  logic chain_fifo_empty;
  chain_t chain_head;
  logic chain_pop;
  logic walk_active_r;
  logic walk_active_nxt;
  cell_t walk_cell_r;
  cell_t walk_cell_nxt;
  pkt_cells_t walk_left_r;
  pkt_cells_t walk_left_nxt;
  logic walk_read_r;
  logic engine_want;
  logic engine_slot;
  logic engine_read;
  logic engine_push;
  logic [STARVE_W-1:0] starve_r;
  logic [STARVE_W-1:0] starve_nxt;
  logic stall_r;
  logic stall_nxt;
  logic stall_prev_r;

  // Free count
  cell_cnt_t free_total_r;
  cell_cnt_t free_total_nxt;

  // Egress read announcement and issue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_announced_r <= 1'b0;
    end else begin
      rd_announced_r <= i_rd_bank_nxt_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_bank_r <= i_rd_bank_nxt;
    if (i_rd_valid) begin
      rd_issued_bank_r <= cell_bank(i_rd_cell);
    end
  end

  // Bank order by free cells, one cycle old, ties to the lower bank
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int other = 0; other < NUM_BANKS; other++) begin
        freer_nxt[bank][other] = free_count[bank] > free_count[other] ||
            (free_count[bank] == free_count[other] && bank < other);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freer_r <= BANK_ORDER;
    end else begin
      freer_r <= freer_nxt;
    end
  end

  // Write steering
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      write_eligible[bank] = free_head_valid[bank] &&
          !(rd_announced_r && rd_bank_r == bank_t'(bank));
    end
  end

  always_comb begin
    write_bank = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      write_pick[bank] = write_eligible[bank];
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (other != bank && write_eligible[other] && !freer_r[bank][other]) begin
          write_pick[bank] = 1'b0;
        end
      end
      if (write_pick[bank]) begin
        write_bank = bank_t'(bank);
      end
    end
  end

  assign o_cw_ready = init_done_r && |write_eligible;
  assign cw_fire = i_cw_valid && o_cw_ready;
  assign new_cell = make_cell(free_head[write_bank], write_bank);
  assign o_cw_cell = new_cell;

  // Packet linking
  assign link_we = cw_fire && !i_cw.first;

  always_comb begin
    packet_open_nxt = packet_open_r;
    if (cw_fire) begin
      packet_open_nxt = !i_cw.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      packet_open_r <= 1'b0;
    end else begin
      packet_open_r <= packet_open_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cw_fire) begin
      prev_cell_r <= new_cell;
    end
  end

  // Data banks
  data_t bank_rdata[NUM_BANKS];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic bank_read;
    logic bank_write;
    row_t bank_addr;

    assign bank_read  = i_rd_valid && cell_bank(i_rd_cell) == bank_t'(bank);
    assign bank_write = cw_fire && write_pick[bank];
    assign bank_addr  = bank_write ? free_head[bank] : cell_row(i_rd_cell);

    gtm_ram_sp #(
        .DEPTH(BANK_CELLS),
        .WIDTH(DATA_W)
    ) u_data (
        .i_clk  (i_clk),
        .i_en   (bank_read || bank_write),
        .i_we   (bank_write),
        .i_addr (bank_addr),
        .i_wdata(i_cw.data),
        .o_rdata(bank_rdata[bank])
    );

`ifndef SYNTHESIS
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bank_read && bank_write));
`endif
  end

  assign o_rd_data = bank_rdata[rd_issued_bank_r];

  // Link RAM, egress reads first
  assign engine_slot = !rd_announced_r || stall_prev_r;
  assign link_re = i_rd_valid || engine_read;
  assign link_raddr = i_rd_valid ? i_rd_cell : walk_cell_r;

  gtm_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CELL_W)
  ) u_link (
      .i_clk  (i_clk),
      .i_re   (link_re),
      .i_raddr(cell_addr(link_raddr)),
      .o_rdata(link_rdata),
      .i_we   (link_we),
      .i_waddr(cell_addr(prev_cell_r)),
      .i_wdata(new_cell)
  );

  assign o_rd_next = link_rdata;

  // Multicast reference counts
  logic   refs_chain_valid;
  chain_t refs_chain;
  logic   refs_chain_ready;
  logic   refs_hurry;

  gtm_cell_refs #(
      .NUM_CELLS(NUM_CELLS)
  ) u_refs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init_done       (init_done_r),
      .i_issue_valid     (i_issue_valid),
      .i_issue           (i_issue),
      .o_issue_ready     (o_issue_ready),
      .i_egr_done_valid  (i_egr_done_valid),
      .i_egr_done        (i_egr_done),
      .i_flush_done_valid(i_flush_done_valid),
      .i_flush_done      (i_flush_done),
      .o_flush_done_ready(o_flush_done_ready),
      .o_rel_valid       (o_rel_valid),
      .o_rel             (o_rel),
      .i_rel_ready       (i_rel_ready),
      .o_chain_valid     (refs_chain_valid),
      .o_chain           (refs_chain),
      .i_chain_ready     (refs_chain_ready),
      .o_hurry           (refs_hurry)
  );

  // Chain input, malformed packets first
  gtm_fifo #(
      .DEPTH(CHAIN_FIFO_DEPTH),
      .WIDTH($bits(chain_t))
  ) u_chain_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push ((i_chain_valid && o_chain_ready) || (refs_chain_valid && refs_chain_ready)),
      .i_data (i_chain_valid ? i_chain : refs_chain),
      .o_full (chain_fifo_full),
      .i_pop  (chain_pop),
      .o_data (chain_head),
      .o_empty(chain_fifo_empty),
      .o_count(chain_fifo_count)
  );

  assign o_chain_ready = init_done_r && !chain_fifo_full;
  assign refs_chain_ready = init_done_r && !chain_fifo_full && !i_chain_valid;

  // The egress is the only source of copies done that cannot wait, so it
  // stops while retired packets back up. Each of its last beats would
  // otherwise take the release slot that a retired packet needs.
  assign o_egr_hold = refs_hurry;

  logic unused_chain_count;

  assign unused_chain_count = ^chain_fifo_count;

  // Free engine walk. A cell is pushed to its bank's engine list in the cycle
  // its link is read. That is safe because the link of a reallocated cell is
  // written no earlier than the cycle after the cell leaves its free list again.
  assign engine_want = walk_active_r && !walk_read_r;
  assign engine_read = engine_want && engine_slot;
  assign engine_push = engine_read;
  assign chain_pop = !walk_active_r && !chain_fifo_empty;

  always_comb begin
    walk_active_nxt = walk_active_r;
    walk_cell_nxt   = walk_cell_r;
    walk_left_nxt   = walk_left_r;

    if (walk_read_r && walk_active_r) begin
      walk_cell_nxt = link_rdata;
    end
    if (engine_read) begin
      walk_left_nxt = walk_left_r - 1'b1;
      if (walk_left_r == pkt_cells_t'(1)) begin
        walk_active_nxt = 1'b0;
      end
    end
    if (chain_pop) begin
      walk_active_nxt = 1'b1;
      walk_cell_nxt   = chain_head.first_cell;
      walk_left_nxt   = chain_head.cells;
    end
  end

  // Forced slot for the engine, in every slot it wants while retired
  // multicast packets back up
  always_comb begin
    starve_nxt = '0;
    stall_nxt  = 1'b0;
    if (engine_want && !engine_slot) begin
      starve_nxt = starve_r + 1'b1;
      stall_nxt  = starve_r == STARVE_W'(ENGINE_SLOT_PERIOD - 4) || refs_hurry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_active_r <= 1'b0;
      walk_left_r   <= '0;
      walk_read_r   <= 1'b0;
      starve_r      <= '0;
      stall_r       <= 1'b0;
      stall_prev_r  <= 1'b0;
    end else begin
      walk_active_r <= walk_active_nxt;
      walk_left_r   <= walk_left_nxt;
      walk_read_r   <= engine_read;
      starve_r      <= starve_nxt;
      stall_r       <= stall_nxt;
      stall_prev_r  <= stall_r;
    end
  end

  always_ff @(posedge i_clk) begin
    walk_cell_r <= walk_cell_nxt;
  end

  assign o_rd_stall_nxt = stall_r;

  // Free lists, one for single frees and one for the engine per bank. A write
  // takes from the single list first.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_free
    logic single_hit;
    logic bank_pop;
    logic single_pop;
    logic engine_pop;
    row_t single_head;
    row_t engine_head;
    logic single_valid;
    logic engine_valid;
    bank_cnt_t single_count;
    bank_cnt_t engine_count;
    logic single_init_done;
    logic engine_init_done;

    assign single_hit = i_free_valid && cell_bank(i_free_cell) == bank_t'(bank);
    assign free_push[bank] = single_hit;
    assign free_push_row[bank] = cell_row(i_free_cell);
    assign engine_push_bank[bank] = engine_push && cell_bank(walk_cell_r) == bank_t'(bank);
    assign bank_pop = cw_fire && write_pick[bank];
    assign single_pop = bank_pop && single_valid;
    assign engine_pop = bank_pop && !single_valid;

    gtm_cell_free_fifo #(
        .DEPTH(BANK_CELLS),
        .WIDTH(ROW_W)
    ) u_free (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push      (free_push[bank]),
        .i_push_data (free_push_row[bank]),
        .i_pop       (single_pop),
        .o_head      (single_head),
        .o_head_valid(single_valid),
        .o_count     (single_count),
        .o_init_done (single_init_done)
    );

    gtm_cell_free_fifo #(
        .DEPTH      (BANK_CELLS),
        .WIDTH      (ROW_W),
        .START_EMPTY(1'b1)
    ) u_engine_free (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push      (engine_push_bank[bank]),
        .i_push_data (cell_row(walk_cell_r)),
        .i_pop       (engine_pop),
        .o_head      (engine_head),
        .o_head_valid(engine_valid),
        .o_count     (engine_count),
        .o_init_done (engine_init_done)
    );

    assign free_head[bank] = single_valid ? single_head : engine_head;
    assign free_head_valid[bank] = single_valid || engine_valid;
    assign free_count[bank] = single_count + engine_count;
    assign free_init_done[bank] = single_init_done && engine_init_done;
  end

  // Free count
  always_comb begin
    free_total_nxt = free_total_r;
    if (i_free_valid) begin
      free_total_nxt = free_total_nxt + 1'b1;
    end
    if (engine_push) begin
      free_total_nxt = free_total_nxt + 1'b1;
    end
    if (cw_fire) begin
      free_total_nxt = free_total_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_total_r <= cell_cnt_t'(NUM_CELLS);
      init_done_r  <= 1'b0;
    end else begin
      free_total_r <= free_total_nxt;
      init_done_r  <= &free_init_done;
    end
  end

  assign o_free_cells = free_total_r;
  assign o_init_done  = init_done_r;

`ifndef SYNTHESIS
  a_write_avoids_read_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cw_fire && rd_announced_r |-> write_bank != rd_bank_r);

  a_read_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> rd_announced_r && cell_bank(
      i_rd_cell
  ) == rd_bank_r);

  a_no_read_in_forced_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> !stall_prev_r);

  a_one_write_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cw_fire |-> $onehot(write_pick));

  // The ranking is one cycle old, so a write is checked against the counts
  // of the cycle before
  bank_cnt_t [NUM_BANKS-1:0] free_count_prev_r;

  always_ff @(posedge i_clk) begin
    free_count_prev_r <= free_count;
  end

  for (genvar other = 0; other < NUM_BANKS; other++) begin : g_freest
    a_write_to_freest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cw_fire && write_eligible[other] |->
        free_count_prev_r[write_bank] >= free_count_prev_r[other]);
  end

  // A packet dropped partway ends without a last cell, so only a middle or
  // last cell needs an open packet
  a_packet_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cw_fire && !i_cw.first |-> packet_open_r);

  a_no_traffic_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done_r |-> !i_free_valid && !i_rd_valid && !i_chain_valid);

  a_chain_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chain_valid |-> i_chain.cells != '0);

  a_engine_slot_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      starve_r < STARVE_W'(ENGINE_SLOT_PERIOD - 1));

  // A walking engine frees a cell at least once in every ENGINE_SLOT_PERIOD
  // cycles, so a chain of n cells is free within n periods of its start
  int walk_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !walk_active_r || engine_push) begin
      walk_wait_r <= 0;
    end else begin
      walk_wait_r <= walk_wait_r + 1;
    end
  end

  a_walk_frees_in_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_wait_r < ENGINE_SLOT_PERIOD);

  a_read_cell_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> 32'(i_rd_cell) < NUM_CELLS);

  a_free_cell_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid |-> 32'(i_free_cell) < NUM_CELLS);

  a_chain_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chain_valid |-> 32'(i_chain.first_cell) < NUM_CELLS);

  // Free count against the lists
  logic [31:0] list_sum;

  always_comb begin
    list_sum = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      list_sum = list_sum + 32'(free_count[bank]);
    end
  end

  a_free_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_done_r |-> 32'(free_total_r) == list_sum);

  // Shadow of held cells: a cell is allocated only while free and freed only while held
  logic held_r[NUM_CELLS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < NUM_CELLS; index++) begin
        held_r[index] <= 1'b0;
      end
    end else begin
      if (cw_fire) begin
        a_alloc_free_cell : assert (!held_r[cell_addr(new_cell)]);
        held_r[cell_addr(new_cell)] <= 1'b1;
      end
      if (i_free_valid) begin
        a_free_held_cell : assert (held_r[cell_addr(i_free_cell)]);
        held_r[cell_addr(i_free_cell)] <= 1'b0;
      end
      if (engine_push) begin
        a_walk_held_cell : assert (held_r[cell_addr(walk_cell_r)]);
        held_r[cell_addr(walk_cell_r)] <= 1'b0;
      end
      if (i_free_valid && engine_push) begin
        a_two_frees_differ : assert (i_free_cell != walk_cell_r);
      end
    end
  end

  // Cells in the free lists and cells held add up to the total
  int held_cells;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_cells <= 0;
    end else begin
      held_cells <= held_cells + int'(cw_fire) - int'(i_free_valid) - int'(engine_push);
    end
  end

  a_cells_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_done_r |-> int'(list_sum) + held_cells == NUM_CELLS);
`endif

endmodule
