// Reference counts of multicast packets, kept as the copies left per first
// cell. The ingress sets the count when a packet ends, and every copy done,
// at the egress or by a flush, takes one off in the same read-modify-write
// pipeline, so two copies done in one cycle are counted one after the other.
// The copy that takes the count to zero retires the packet: its shared share
// is released, and then its chain goes to the free engine.
module gtm_cell_refs
  import gtm_pkg::*;
#(
    parameter int NUM_CELLS = 16384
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

  typedef logic [CELL_ADDR_W-1:0] cell_addr_t;

  // A reduced build uses only the low bits of cell numbers
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cell_addr_t cell_addr(cell_t cell_num);
    return cell_addr_t'(cell_num);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Retire FIFO status, read by the input select
  logic retire_full;
  logic retire_empty;
  logic [RETIRE_CNT_W-1:0] retire_count;

  // S0: one operation per cycle, egress first
  logic issue_take;
  logic flush_take;
  logic done_take;
  copy_done_t done_in;

  assign issue_take = i_issue_valid && o_issue_ready;
  assign flush_take = i_flush_done_valid && o_flush_done_ready;
  assign done_take = i_egr_done_valid || flush_take;
  assign done_in = i_egr_done_valid ? i_egr_done : i_flush_done;

  assign o_issue_ready = i_init_done && !i_egr_done_valid;

  // A flush waits while retired packets back up, because the egress cannot.
  assign o_flush_done_ready = i_init_done && !i_egr_done_valid && !i_issue_valid
      && int'(retire_count) < HURRY_LEVEL;

  // Copies left per first cell. Only this pipeline writes it, and an issue
  // always writes a count before any copy of that packet can be done.
  logic left_we;
  cell_addr_t left_waddr;
  copies_t left_wdata;
  copies_t left_rdata;

  gtm_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(COPIES_W)
  ) u_left_ram (
      .i_clk  (i_clk),
      .i_re   (done_take),
      .i_raddr(cell_addr(done_in.first_cell)),
      .o_rdata(left_rdata),
      .i_we   (left_we),
      .i_waddr(left_waddr),
      .i_wdata(left_wdata)
  );

  // S1: count update, forwarded from the write of the cycle before
  logic s1_issue_r;
  logic s1_done_r;
  copy_issue_t s1_issue_data_r;
  copy_done_t s1_done_data_r;
  logic last_we_r;
  cell_addr_t last_waddr_r;
  copies_t last_wdata_r;
  copies_t left_now;
  copies_t left_new;
  logic retire;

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

  assign left_now = last_we_r && last_waddr_r == cell_addr(s1_done_data_r.first_cell)
      ? last_wdata_r : left_rdata;
  assign left_new = left_now - 1'b1;
  assign retire = s1_done_r && left_new == '0;

  assign left_we = s1_issue_r || s1_done_r;
  assign left_waddr = s1_issue_r ? cell_addr(s1_issue_data_r.first_cell)
      : cell_addr(s1_done_data_r.first_cell);
  assign left_wdata = s1_issue_r ? s1_issue_data_r.copies : left_new;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_we_r <= 1'b0;
    end else begin
      last_we_r <= left_we;
    end
  end

  always_ff @(posedge i_clk) begin
    last_waddr_r <= left_waddr;
    last_wdata_r <= left_wdata;
  end

  // Retired packets
  copy_done_t retire_head;
  logic retire_pop;
  logic rel_sent_r;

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

  assign o_rel_valid = !retire_empty && !rel_sent_r;
  assign o_rel = '{
          qid: retire_head.qid,
          iport: retire_head.iport,
          prio: retire_head.prio,
          cells: retire_head.cells,
          headroom: retire_head.headroom,
          rel_queue: 1'b0,
          rel_shared: 1'b1
      };

  assign o_chain_valid = !retire_empty && rel_sent_r;
  assign o_chain = '{first_cell: retire_head.first_cell, cells: retire_head.cells};
  assign retire_pop = o_chain_valid && i_chain_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_sent_r <= 1'b0;
    end else if (retire_pop) begin
      rel_sent_r <= 1'b0;
    end else if (o_rel_valid && i_rel_ready) begin
      rel_sent_r <= 1'b1;
    end
  end

  assign o_hurry = int'(retire_count) >= HURRY_LEVEL;

`ifndef SYNTHESIS
  a_retire_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |-> !retire_full);

  a_count_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_done_r |-> left_now != '0);

  a_issue_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> i_issue.copies != '0 && int'(i_issue.copies) <= NUM_PORTS);

  a_one_operation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s1_issue_r && s1_done_r));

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
      if (retire_pop) begin
        retired_r[cell_addr(retire_head.first_cell)] <= 1'b0;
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
