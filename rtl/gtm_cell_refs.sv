// Reference counts of multicast packets, kept as the copies left per first
// cell. The ingress sets the count when a packet ends, and every copy done,
// at the egress or by a flush, takes one off in the same read-modify-write
// pipeline, so two copies done in one cycle are counted one after the other.
// The counts are split over one RAM per buffer bank, so an issue and a copy
// done in different banks are taken in the same cycle, and a copy done at the
// egress waits in a short FIFO while an issue takes its bank. The copy that
// takes the count to zero retires the packet: its shared share is released,
// and then its chain goes to the free engine.
module gtm_cell_refs
  import gtm_pkg::*;
#(
    parameter int NUM_CELLS   = 16384,
    parameter int EGR_DEPTH   = 8,
    parameter int EGR_LEVEL   = 4,
    parameter int CHAIN_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Copies issued, from the ingress
    input  logic        i_issue_valid,
    input  copy_issue_t i_issue,
    output logic        o_issue_ready,

    // Copies done at the egress, never stalled, and by flushes
    input  logic       i_egr_done_valid,
    input  copy_done_t i_egr_done,
    input  logic       i_flush_done_valid,
    input  copy_done_t i_flush_done,
    output logic       o_flush_done_ready,

    // Retired packets: shared release first, then the chain
    output logic   o_rel_valid,
    output rel_t   o_rel,
    input  logic   i_rel_ready,
    output logic   o_chain_valid,
    output chain_t o_chain,
    input  logic   i_chain_ready,

    // Retired packets are backing up, so the free engine should take slots
    output logic o_hurry
);

  localparam int CELL_ADDR_W = $clog2(NUM_CELLS);
  localparam int RETIRE_DEPTH = 32;
  localparam int HURRY_LEVEL = 8;
  localparam int RETIRE_CNT_W = $clog2(RETIRE_DEPTH + 1);
  localparam int EGR_CNT_W = $clog2(EGR_DEPTH + 1);
  localparam int CHAIN_CNT_W = $clog2(CHAIN_DEPTH + 1);

  // A build of one cell per bank keeps a spare row, as a RAM needs two
  localparam int ROW_W = CELL_ADDR_W > BANK_W ? CELL_ADDR_W - BANK_W : 1;
  localparam int BANK_ROWS = 1 << ROW_W;

  typedef logic [CELL_ADDR_W-1:0] cell_addr_t;
  typedef logic [ROW_W-1:0] row_addr_t;

  // A reduced build uses only the low bits of cell numbers
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cell_addr_t cell_addr(cell_t cell_num);
    return cell_addr_t'(cell_num);
  endfunction

  function automatic row_addr_t cell_row(cell_t cell_num);
    return row_addr_t'(cell_num >> BANK_W);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Retire FIFO status, read by the input select
  logic retire_full;
  logic retire_empty;
  logic [RETIRE_CNT_W-1:0] retire_count;

  // Copies done at the egress, in order. The FIFO goes first once it holds
  // EGR_LEVEL entries, so it never fills.
  logic egr_full;
  logic egr_empty;
  logic egr_push;
  logic egr_pop;
  logic egr_bypass;
  copy_done_t egr_head;
  logic [EGR_CNT_W-1:0] egr_count;
  logic egr_first;

  gtm_fifo #(
      .DEPTH(EGR_DEPTH),
      .WIDTH($bits(copy_done_t))
  ) u_egr_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (egr_push),
      .i_data (i_egr_done),
      .o_full (egr_full),
      .i_pop  (egr_pop),
      .o_data (egr_head),
      .o_empty(egr_empty),
      .o_count(egr_count)
  );

  assign egr_first = int'(egr_count) >= EGR_LEVEL;

  // S0: an issue first unless the egress copies back up, the egress in the
  // same cycle if its bank differs, and a flush alone. An egress copy passes
  // the empty FIFO when its bank is free.
  logic issue_take;
  logic flush_take;
  logic done_take;
  copy_done_t done_in;
  bank_t issue_bank;
  bank_t done_bank;

  assign issue_bank = cell_bank(i_issue.first_cell);
  assign o_issue_ready = i_init_done && !egr_first;
  assign issue_take = i_issue_valid && o_issue_ready;
  assign egr_pop = !egr_empty && !(issue_take && cell_bank(egr_head.first_cell) == issue_bank);
  assign egr_bypass = egr_empty && i_egr_done_valid
      && !(issue_take && cell_bank(i_egr_done.first_cell) == issue_bank);
  assign egr_push = i_egr_done_valid && !egr_bypass;
  assign flush_take = i_flush_done_valid && o_flush_done_ready;
  assign done_take = egr_pop || egr_bypass || flush_take;
  assign done_in = egr_pop ? egr_head : egr_bypass ? i_egr_done : i_flush_done;
  assign done_bank = cell_bank(done_in.first_cell);

  // A flush waits while retired packets back up, because the egress cannot.
  // It also waits for the egress copies done before it, so that copies are
  // counted in the order of their queue releases.
  assign o_flush_done_ready = i_init_done && egr_empty && !i_egr_done_valid && !i_issue_valid
      && int'(retire_count) < HURRY_LEVEL;

  // Copies left per first cell, one RAM per bank. Only this pipeline writes
  // them, and an issue always writes a count before any copy of that packet
  // can be done.
  logic [NUM_BANKS-1:0] left_re;
  logic [NUM_BANKS-1:0] left_we;
  row_addr_t left_waddr[NUM_BANKS];
  copies_t left_wdata[NUM_BANKS];
  copies_t left_rdata[NUM_BANKS];

  // S1: count update, forwarded from the counts written the cycle before
  logic s1_issue_r;
  logic s1_done_r;
  copy_issue_t s1_issue_data_r;
  copy_done_t s1_done_data_r;
  logic last_we_r;
  cell_addr_t last_waddr_r;
  copies_t last_wdata_r;
  logic last_issue_r;
  cell_addr_t last_issue_addr_r;
  copies_t last_issue_copies_r;
  copies_t left_now;
  copies_t left_new;
  logic retire;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_left_bank
    assign left_re[bank] = done_take && done_bank == bank_t'(bank);
    assign left_we[bank] = (s1_issue_r && cell_bank(s1_issue_data_r.first_cell) == bank_t'(bank))
        || (s1_done_r && cell_bank(s1_done_data_r.first_cell) == bank_t'(bank));
    assign left_waddr[bank] = s1_done_r && cell_bank(s1_done_data_r.first_cell) == bank_t'(bank)
        ? cell_row(s1_done_data_r.first_cell) : cell_row(s1_issue_data_r.first_cell);
    assign left_wdata[bank] = s1_done_r && cell_bank(s1_done_data_r.first_cell) == bank_t'(bank)
        ? left_new : s1_issue_data_r.copies;

    gtm_ram_1r1w #(
        .DEPTH(BANK_ROWS),
        .WIDTH(COPIES_W)
    ) u_left_ram (
        .i_clk  (i_clk),
        .i_re   (left_re[bank]),
        .i_raddr(cell_row(done_in.first_cell)),
        .o_rdata(left_rdata[bank]),
        .i_we   (left_we[bank]),
        .i_waddr(left_waddr[bank]),
        .i_wdata(left_wdata[bank])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_issue_r <= 1'b0;
      s1_done_r  <= 1'b0;
    end else begin
      s1_issue_r <= issue_take;
      s1_done_r  <= done_take;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_issue_data_r <= i_issue;
    s1_done_data_r  <= done_in;
  end

  assign left_now = last_we_r && last_waddr_r == cell_addr(s1_done_data_r.first_cell) ? last_wdata_r
      : last_issue_r && last_issue_addr_r == cell_addr(s1_done_data_r.first_cell) ? last_issue_copies_r
      : left_rdata[cell_bank(s1_done_data_r.first_cell)];
  assign left_new = left_now - 1'b1;
  assign retire = s1_done_r && left_new == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_we_r <= 1'b0;
      last_issue_r <= 1'b0;
    end else begin
      last_we_r <= s1_done_r;
      last_issue_r <= s1_issue_r;
    end
  end

  always_ff @(posedge i_clk) begin
    last_waddr_r <= cell_addr(s1_done_data_r.first_cell);
    last_wdata_r <= left_new;
    last_issue_addr_r <= cell_addr(s1_issue_data_r.first_cell);
    last_issue_copies_r <= s1_issue_data_r.copies;
  end

  // Retired packets: the shared release leaves from the retire FIFO, and the
  // chain then waits for the free engine in a FIFO of its own, so releases
  // can go back to back.
  copy_done_t retire_head;
  logic retire_pop;
  logic chain_full;
  logic chain_empty;
  logic [CHAIN_CNT_W-1:0] chain_count;
  chain_t chain_in;

  gtm_fifo #(
      .DEPTH(RETIRE_DEPTH),
      .WIDTH($bits(copy_done_t))
  ) u_retire_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (retire),
      .i_data (s1_done_data_r),
      .o_full (retire_full),
      .i_pop  (retire_pop),
      .o_data (retire_head),
      .o_empty(retire_empty),
      .o_count(retire_count)
  );

  assign o_rel_valid = !retire_empty && !chain_full;
  assign o_rel = '{
          qid: retire_head.qid,
          iport: retire_head.iport,
          prio: retire_head.prio,
          cells: retire_head.cells,
          headroom: retire_head.headroom,
          rel_queue: 1'b0,
          rel_shared: 1'b1
      };
  assign retire_pop = o_rel_valid && i_rel_ready;
  assign chain_in = '{first_cell: retire_head.first_cell, cells: retire_head.cells};

  gtm_fifo #(
      .DEPTH(CHAIN_DEPTH),
      .WIDTH($bits(chain_t))
  ) u_chain_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (retire_pop),
      .i_data (chain_in),
      .o_full (chain_full),
      .i_pop  (o_chain_valid && i_chain_ready),
      .o_data (o_chain),
      .o_empty(chain_empty),
      .o_count(chain_count)
  );

  assign o_chain_valid = !chain_empty;

  assign o_hurry = int'(retire_count) >= HURRY_LEVEL;

  logic unused_chain_count;

  assign unused_chain_count = ^chain_count;

`ifndef SYNTHESIS
  a_retire_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |-> !retire_full);

  a_count_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_done_r |-> left_now != '0);

  a_egress_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) egr_push |-> !egr_full);

  a_issue_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> i_issue.copies != '0 && int'(i_issue.copies) <= NUM_PORTS);

  a_one_operation_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_issue_r && s1_done_r |-> cell_bank(s1_issue_data_r.first_cell) != cell_bank(s1_done_data_r.first_cell));

  a_chain_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chain_valid && !i_chain_ready |=> o_chain_valid && $stable(
      o_chain
  ));

  a_release_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid && !i_rel_ready |=> o_rel_valid && $stable(
      o_rel
  ));

  // Shadow of live counts: a copy is done only for a packet that was issued
  // and not yet retired
  logic live_r[NUM_CELLS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < NUM_CELLS; index++) begin
        live_r[index] <= 1'b0;
      end
    end else begin
      if (s1_issue_r) begin
        a_issue_unused : assert (!live_r[cell_addr(s1_issue_data_r.first_cell)]);
        live_r[cell_addr(s1_issue_data_r.first_cell)] <= 1'b1;
      end
      if (s1_done_r) begin
        a_done_issued : assert (live_r[cell_addr(s1_done_data_r.first_cell)]);
        if (retire) begin
          live_r[cell_addr(s1_done_data_r.first_cell)] <= 1'b0;
        end
      end
    end
  end

  // Shadow of retired chains: a packet retires once, and its chain goes to
  // the free engine once, after the retire
  logic retired_r[NUM_CELLS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < NUM_CELLS; index++) begin
        retired_r[index] <= 1'b0;
      end
    end else begin
      if (o_chain_valid && i_chain_ready) begin
        retired_r[cell_addr(o_chain.first_cell)] <= 1'b0;
      end
      if (retire) begin
        retired_r[cell_addr(s1_done_data_r.first_cell)] <= 1'b1;
      end
    end
  end

  a_retire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire |-> !retired_r[cell_addr(s1_done_data_r.first_cell)]);

  a_chain_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chain_valid |-> retired_r[cell_addr(o_chain.first_cell)]);
`endif

endmodule
