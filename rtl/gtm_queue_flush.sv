// Flush and delete barriers of the queue manager. A barrier freezes its queue
// and takes one decision slot in four from the scheduler, in which the queue
// manager peeks the frozen queue and discards its head while it is still ahead
// of the barrier. Each discarded packet goes to the free engine, to admission
// and to the statistics, or as a multicast copy to the reference counts.
module gtm_queue_flush
  import gtm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Barrier from the enqueue update, with the enqueue count it ends at
    input logic                  i_barrier_valid,
    input qid_t                  i_barrier_qid,
    input logic [DESC_CNT_W-1:0] i_barrier_until,

    // Held slot: the dequeue count of the peek, and the discard it commits
    input  logic [DESC_CNT_W-1:0] i_deq_count,
    output logic                  o_hold,
    output logic                  o_discard,

    // Discarded packet leaving the pop stage
    input logic  i_discard_out,
    input logic  i_discard_valid,
    input qid_t  i_discard_qid,
    input desc_t i_discard_desc,

    output logic       o_frozen_valid,
    output qid_t       o_frozen_qid,
    output logic       o_pick_hold,
    output logic       o_flush_chain_valid,
    output chain_t     o_flush_chain,
    input  logic       i_flush_chain_ready,
    output logic       o_flush_rel_valid,
    output rel_t       o_flush_rel,
    input  logic       i_flush_rel_ready,
    output logic       o_flush_copy_valid,
    output copy_done_t o_flush_copy,
    input  logic       i_flush_copy_ready,
    output logic       o_flush_drop_valid,
    output qid_t       o_flush_drop_qid,
    input  logic       i_flush_drop_ready,
    output logic       o_flush_done,
    output logic       o_flush_egr_hold,
    output logic       o_flush_rel_first
);

  localparam int FLUSH_DEPTH = 4;
  localparam int FLUSH_COUNT_W = $clog2(FLUSH_DEPTH + 1);
  localparam int FLUSH_SLOT_PERIOD = 4;
  localparam int FLUSH_GAP_W = $clog2(FLUSH_SLOT_PERIOD);
  localparam int REL_WAIT_LIMIT = 9;
  localparam int REL_WAIT_W = $clog2(REL_WAIT_LIMIT + 1);

  typedef logic [DESC_CNT_W-1:0] desc_cnt_t;

  typedef struct packed {
    qid_t  qid;
    desc_t desc;
  } flush_entry_t;

  // Barrier and held slots
  logic                             flush_active_r;
  logic                             flush_walk_r;
  qid_t                             flush_qid_r;
  desc_cnt_t                        flush_until_r;
  logic         [  FLUSH_GAP_W-1:0] flush_gap_r;
  logic                             flush_hold_r;
  logic                             flush_hold_nxt;
  logic                             flush_peek_r;
  logic                             flush_discard;

  // Discards
  logic                             flush_push;
  logic                             flush_pop;
  logic                             flush_full;
  logic                             flush_empty;
  logic         [FLUSH_COUNT_W-1:0] flush_count;
  flush_entry_t                     flush_in;
  flush_entry_t                     flush_head;
  logic                             flush_chain_sent_r;
  logic                             flush_rel_sent_r;
  logic                             flush_copy_sent_r;
  logic                             flush_drop_sent_r;
  logic                             flush_drop_done;
  logic                             flush_chain_done;
  logic                             flush_rel_done;
  logic                             flush_copy_done;
  logic                             flush_mcast;
  logic                             flush_idle;

  // Release slot
  logic         [   REL_WAIT_W-1:0] rel_wait_r;
  logic                             rel_hold_r;
  logic                             rel_first_r;

  // Flush barrier. The enqueue count at the barrier marks the end of the
  // packets ahead of it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_active_r <= 1'b0;
      flush_walk_r   <= 1'b0;
      flush_gap_r    <= '0;
      flush_hold_r   <= 1'b0;
      flush_peek_r   <= 1'b0;
    end else begin
      if (i_barrier_valid) begin
        flush_active_r <= 1'b1;
        flush_walk_r   <= 1'b1;
      end else if (o_flush_done) begin
        flush_active_r <= 1'b0;
      end
      if (flush_peek_r && !flush_discard) begin
        flush_walk_r <= 1'b0;
      end
      if (flush_hold_nxt) begin
        flush_gap_r <= FLUSH_GAP_W'(FLUSH_SLOT_PERIOD - 1);
      end else if (flush_gap_r != '0) begin
        flush_gap_r <= flush_gap_r - 1'b1;
      end
      flush_hold_r <= flush_hold_nxt;
      flush_peek_r <= flush_hold_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_barrier_valid) begin
      flush_qid_r   <= i_barrier_qid;
      flush_until_r <= i_barrier_until;
    end
  end

  // One held slot in FLUSH_SLOT_PERIOD cycles, while the discards have room
  assign flush_hold_nxt = flush_walk_r && !i_barrier_valid && flush_gap_r == '0 && !flush_hold_r
      && !flush_peek_r && !i_discard_out && 32'(flush_count) < FLUSH_DEPTH;
  assign o_pick_hold = flush_hold_r;
  assign o_frozen_valid = flush_active_r;
  assign o_frozen_qid = flush_qid_r;

  // Discarded packets
  assign flush_push = i_discard_valid;
  assign flush_in = '{qid: i_discard_qid, desc: i_discard_desc};

  gtm_fifo #(
      .DEPTH(FLUSH_DEPTH),
      .WIDTH($bits(flush_entry_t))
  ) u_flush_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (flush_push),
      .i_data (flush_in),
      .o_full (flush_full),
      .i_pop  (flush_pop),
      .o_data (flush_head),
      .o_empty(flush_empty),
      .o_count(flush_count)
  );

  // Each discarded packet goes to the free engine and to admission, in either
  // order. A multicast copy gives back its queue share only, and its chain
  // waits for the other copies in the reference counts.
  assign flush_mcast = flush_head.desc.mcast;
  assign o_flush_chain_valid = !flush_empty && !flush_chain_sent_r && !flush_mcast;
  assign o_flush_chain = '{
          first_cell: flush_head.desc.first_cell,
          cells: cells_of(flush_head.desc.length)
      };
  assign o_flush_rel_valid = !flush_empty && !flush_rel_sent_r;
  assign o_flush_rel = '{
          qid: flush_head.qid,
          iport: flush_head.desc.iport,
          prio: flush_head.desc.prio,
          cells: cells_of(flush_head.desc.length),
          headroom: flush_head.desc.headroom,
          rel_queue: 1'b1,
          rel_shared: !flush_mcast
      };
  assign o_flush_copy_valid = !flush_empty && !flush_copy_sent_r && flush_mcast;
  assign o_flush_copy = '{
          qid: flush_head.qid,
          iport: flush_head.desc.iport,
          prio: flush_head.desc.prio,
          headroom: flush_head.desc.headroom,
          cells: cells_of(flush_head.desc.length),
          first_cell: flush_head.desc.first_cell
      };
  assign flush_chain_done = flush_chain_sent_r || flush_mcast
      || (o_flush_chain_valid && i_flush_chain_ready);
  assign flush_rel_done = flush_rel_sent_r || (o_flush_rel_valid && i_flush_rel_ready);
  assign flush_copy_done = flush_copy_sent_r || !flush_mcast
      || (o_flush_copy_valid && i_flush_copy_ready);
  assign o_flush_drop_valid = !flush_empty && !flush_drop_sent_r;
  assign o_flush_drop_qid = flush_head.qid;
  assign flush_drop_done = flush_drop_sent_r || (o_flush_drop_valid && i_flush_drop_ready);
  assign flush_pop = !flush_empty && flush_chain_done && flush_rel_done && flush_copy_done
      && flush_drop_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_chain_sent_r <= 1'b0;
      flush_rel_sent_r   <= 1'b0;
      flush_copy_sent_r  <= 1'b0;
      flush_drop_sent_r  <= 1'b0;
    end else begin
      flush_chain_sent_r <= !flush_empty && flush_chain_done && !flush_pop;
      flush_rel_sent_r   <= !flush_empty && flush_rel_done && !flush_pop;
      flush_copy_sent_r  <= !flush_empty && flush_copy_done && !flush_pop;
      flush_drop_sent_r  <= !flush_empty && flush_drop_done && !flush_pop;
    end
  end

  // Release slot. Admission takes a flush release only in a cycle without an
  // egress release, which 64-byte packets at line rate can fill for good. In
  // its tenth cycle of waiting a release holds the egress for one cycle, and
  // it goes first in the cycle after. So a release leaves at least once every
  // 12 cycles, ahead of the free engine's one cell in 16, and the egress loses
  // at most one cycle in 12.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_wait_r  <= '0;
      rel_hold_r  <= 1'b0;
      rel_first_r <= 1'b0;
    end else begin
      if (!o_flush_rel_valid || i_flush_rel_ready || rel_first_r) begin
        rel_wait_r <= '0;
      end else if (rel_wait_r != REL_WAIT_W'(REL_WAIT_LIMIT)) begin
        rel_wait_r <= rel_wait_r + 1'b1;
      end
      rel_hold_r <= o_flush_rel_valid && !i_flush_rel_ready
          && rel_wait_r == REL_WAIT_W'(REL_WAIT_LIMIT) && !rel_hold_r && !rel_first_r;
      rel_first_r <= rel_hold_r && o_flush_rel_valid && !i_flush_rel_ready;
    end
  end

  assign o_flush_egr_hold = rel_hold_r;
  assign o_flush_rel_first = rel_first_r;

  // Done once the walk has ended and every discard has left
  assign flush_idle = !flush_walk_r && !flush_hold_r && !flush_peek_r && !i_discard_out
      && flush_empty;
  assign o_flush_done = flush_active_r && flush_idle && !i_barrier_valid;

  // Discard of the held slot, while the head is still ahead of the barrier
  assign flush_discard = flush_peek_r && i_deq_count != flush_until_r;
  assign o_hold = flush_hold_r;
  assign o_discard = flush_discard;

  // Read by the checks below alone
  logic unused_signals;

  assign unused_signals = ^{flush_full};

`ifndef SYNTHESIS
  a_sent_only_with_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_empty |-> !flush_chain_sent_r && !flush_rel_sent_r && !flush_copy_sent_r
      && !flush_drop_sent_r);

  a_flush_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_push |-> !flush_full);

  a_rel_first_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_first_r |-> o_flush_rel_valid);

  // A multicast copy can miss its slot while the reference counts are busy
  a_rel_first_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rel_first_r |-> i_flush_rel_ready || o_flush_copy_valid);
`endif

endmodule
