// Descriptor pool and per-queue descriptor lists. Each queue is two sub-lists
// used alternately, so enqueue k and dequeue k both go to sub-list k mod 2 and
// a popped sub-list has four cycles to refill its head from the link RAM. The
// enqueue side and the dequeue side each own their RAMs and read the other's
// counter through a copy, and a queue's occupancy is the difference of the two
// counters. Within one cycle an enqueue is ordered before a pop. A flush or
// delete barrier freezes its queue and discards the packets ahead of it by
// pops of our own, in decision slots taken from the scheduler, and hands each
// discarded packet to the free engine, to admission and to the statistics, or
// a multicast copy to the reference counts.
module gtm_queue_manager
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    parameter int NUM_DESCS  = 16384
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ordered enqueue stream
    input  logic i_enq_valid,
    input  enq_t i_enq,
    output logic o_enq_ready,

    // Activations and moves to the queue scheduler
    output logic o_act_valid,
    output act_t o_act,
    input  logic i_act_ready,

    // Peek in cycle t, entry and pop in t+1, descriptor in t+2
    input  logic  i_peek_valid,
    input  qid_t  i_peek_qid,
    output len_t  o_peek_len,
    output logic  o_peek_more,
    output logic  o_peek_present,
    input  logic  i_pop_valid,
    output logic  o_pop_desc_valid,
    output desc_t o_pop_desc,

    // Flush: the frozen queue, held decision slots and discarded packets
    output logic o_frozen_valid,
    output qid_t o_frozen_qid,
    output logic o_pick_hold,
    output logic o_flush_chain_valid,
    output chain_t o_flush_chain,
    input logic i_flush_chain_ready,
    output logic o_flush_rel_valid,
    output rel_t o_flush_rel,
    input logic i_flush_rel_ready,
    output logic o_flush_copy_valid,
    output copy_done_t o_flush_copy,
    input logic i_flush_copy_ready,
    output logic o_flush_drop_valid,
    output qid_t o_flush_drop_qid,
    input logic i_flush_drop_ready,
    output logic o_flush_done,

    // Release slot of a flush under full egress traffic: the egress is held in
    // one cycle, and the release goes first among the other releases in the next
    output logic o_flush_egr_hold,
    output logic o_flush_rel_first,

    output logic o_init_done
);

  localparam int QUEUE_ADDR_W = $clog2(NUM_QUEUES);
  localparam int DESC_ADDR_W = $clog2(NUM_DESCS);
  localparam int ACT_FIFO_DEPTH = 4;
  localparam int ACT_CNT_W = $clog2(ACT_FIFO_DEPTH + 1);
  localparam int DESC_FREE_W = $clog2(NUM_DESCS + 1);

  typedef logic [DESC_CNT_W-1:0] desc_cnt_t;
  typedef logic [QUEUE_ADDR_W-1:0] queue_addr_t;
  typedef logic [DESC_ADDR_W-1:0] desc_addr_t;

  // Link entry: next descriptor of the sub-list and its packet length
  typedef struct packed {
    desc_idx_t desc;
    len_t      length;
  } link_t;

  // Enqueue-side state of a queue
  typedef struct packed {
    desc_cnt_t       count;
    desc_idx_t [1:0] tail;
  } enq_state_t;

  // Dequeue-side head of one sub-list, valid when refilled by the last pop
  typedef struct packed {
    logic  refilled;
    link_t head;
  } head_t;

  if (NUM_QUEUES > MAX_QUEUES || NUM_DESCS > MAX_DESCS ||
      NUM_QUEUES != 2 ** QUEUE_ADDR_W || NUM_DESCS != 2 ** DESC_ADDR_W) begin : g_bad_size
    $error("gtm_queue_manager needs power-of-two sizes within the package limits");
  end

  // Initialization walk
  logic                          init_r;
  queue_addr_t                   init_addr_r;
  logic                          init_done_r;

  // Enqueue accept stage
  logic                          enq_fire;
  logic                          enq_packet;
  logic                          enq_move;
  logic                          enq_flush;
  logic                          desc_head_valid;
  desc_idx_t                     desc_head;
  logic        [DESC_FREE_W-1:0] desc_free_count;
  logic                          desc_init_done;
  logic        [  ACT_CNT_W-1:0] act_count;

  // Enqueue update stage, one cycle after accept
  logic                          upd_valid_r;
  logic                          upd_move_r;
  logic                          upd_flush_r;
  qid_t                          upd_qid_r;
  link_t                         upd_new_r;
  port_t                         upd_port_r;
  class_t                        upd_cls_r;

  enq_state_t                    enq_state_rdata;
  desc_cnt_t                     deq_count_enq_rdata;
  enq_state_t                    upd_state;
  enq_state_t                    upd_state_new;
  desc_cnt_t                     upd_occupancy;
  logic                          upd_sub;
  logic                          upd_link_we;
  desc_idx_t                     upd_link_addr;
  logic        [            1:0] upd_first_we;
  logic                          upd_activate;

  // Last update, for back-to-back enqueues to one queue
  logic                          last_valid_r;
  qid_t                          last_qid_r;
  link_t                         last_new_r;
  enq_state_t                    last_state_r;

  // Last link write, for the refill read that missed it
  logic                          link_we_r;
  desc_idx_t                     link_waddr_r;
  link_t                         link_wdata_r;

  // Activation FIFO
  logic                          act_push;
  logic                          act_pop;
  act_t                          act_push_data;
  logic                          act_full;
  logic                          act_empty;

  // Peek stage
  logic                          peek_valid;
  qid_t                          peek_qid;
  qid_t                          peek_qid_r;
  desc_cnt_t                     enq_count_peek_rdata;
  desc_cnt_t                     deq_count_peek_rdata;
  head_t                         head_rdata           [2];
  link_t                         first_rdata          [2];
  logic                          peek_sub;
  desc_cnt_t                     peek_stored;
  logic                          peek_in_ram;
  logic                          hit_last;
  logic                          hit_upd;
  logic                          hit_now;
  logic        [            1:0] peek_hits;
  logic                          peek_present;
  logic                          peek_more;
  logic                          peek_refill;
  link_t                         peek_head;

  // Pop stage
  logic                          pop_fire;
  logic                          out_valid_r;
  qid_t                          out_qid_r;
  logic                          out_sub_r;
  logic                          out_refill_r;
  desc_idx_t                     out_desc_r;
  link_t                         link_rdata;
  link_t                         refill_next;
  desc_t                         desc_rdata;

  // Flush
  logic                          flush_hold;
  logic                          flush_discard;
  logic                          flush_push;
  logic                          out_flush_r;

  // Refill write stage
  logic                          refill_valid_r;
  qid_t                          refill_qid_r;
  logic                          refill_sub_r;
  head_t                         refill_head_r;

  // A reduced build uses only the low bits of queue and descriptor numbers,
  // whose upper bits are zero there.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic queue_addr_t queue_addr(qid_t qid);
    return queue_addr_t'(qid);
  endfunction

  function automatic desc_addr_t desc_addr(desc_idx_t desc);
    return desc_addr_t'(desc);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Initialization
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r      <= 1'b1;
      init_addr_r <= '0;
      init_done_r <= 1'b0;
    end else begin
      if (init_r) begin
        init_addr_r <= init_addr_r + 1'b1;
        if (init_addr_r == queue_addr_t'(NUM_QUEUES - 1)) begin
          init_r <= 1'b0;
        end
      end
      init_done_r <= !init_r && desc_init_done;
    end
  end

  // Enqueue accept. An accepted enqueue pushes its activation one cycle
  // later, so the room it needs is the count after this cycle's push and pop.
  assign act_pop = o_act_valid && i_act_ready;
  assign o_enq_ready = init_done_r && desc_head_valid &&
      32'(act_count) + 32'(upd_valid_r || upd_move_r) - 32'(act_pop) < ACT_FIFO_DEPTH;
  assign enq_fire = i_enq_valid && o_enq_ready;
  assign enq_packet = enq_fire && i_enq.op == ENQ_PACKET;
  assign enq_move = enq_fire && i_enq.op == ENQ_MOVE;
  assign enq_flush = enq_fire && (i_enq.op == ENQ_FLUSH || i_enq.op == ENQ_DELETE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
      upd_move_r  <= 1'b0;
      upd_flush_r <= 1'b0;
    end else begin
      upd_valid_r <= enq_packet;
      upd_move_r  <= enq_move;
      upd_flush_r <= enq_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enq_fire) begin
      upd_qid_r        <= i_enq.qid;
      upd_new_r.desc   <= desc_head;
      upd_new_r.length <= i_enq.desc.length;
      upd_port_r       <= i_enq.port;
      upd_cls_r        <= i_enq.cls;
    end
  end

  // Descriptor pool
  gtm_cell_free_fifo #(
      .DEPTH    (NUM_DESCS),
      .WIDTH    (DESC_W),
      .LAZY_FILL(1'b1)
  ) u_desc_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (out_valid_r),
      .i_push_data (out_desc_r),
      .i_pop       (enq_packet),
      .o_head      (desc_head),
      .o_head_valid(desc_head_valid),
      .o_count     (desc_free_count),
      .o_init_done (desc_init_done)
  );

  gtm_ram_1r1w #(
      .DEPTH(NUM_DESCS),
      .WIDTH($bits(desc_t))
  ) u_desc (
      .i_clk  (i_clk),
      .i_re   (pop_fire),
      .i_raddr(desc_addr(peek_head.desc)),
      .o_rdata(desc_rdata),
      .i_we   (enq_packet),
      .i_waddr(desc_addr(desc_head)),
      .i_wdata(i_enq.desc)
  );

  // Enqueue side RAMs, read at accept
  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(enq_state_t))
  ) u_enq_state (
      .i_clk  (i_clk),
      .i_re   (enq_packet || enq_flush),
      .i_raddr(queue_addr(i_enq.qid)),
      .o_rdata(enq_state_rdata),
      .i_we   (init_r || upd_valid_r),
      .i_waddr(init_r ? init_addr_r : queue_addr(upd_qid_r)),
      .i_wdata(init_r ? '0 : upd_state_new)
  );

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(DESC_CNT_W)
  ) u_deq_count_enq (
      .i_clk  (i_clk),
      .i_re   (enq_packet),
      .i_raddr(queue_addr(i_enq.qid)),
      .o_rdata(deq_count_enq_rdata),
      .i_we   (init_r || pop_fire),
      .i_waddr(init_r ? init_addr_r : queue_addr(peek_qid_r)),
      .i_wdata(init_r ? '0 : deq_count_peek_rdata + 1'b1)
  );

  // Enqueue update. Sub-list s still holds the predecessor of this packet
  // when the queue holds two or more, so the packet is linked behind that
  // tail; otherwise it becomes the sub-list's first entry.
  assign upd_state = last_valid_r && last_qid_r == upd_qid_r ? last_state_r : enq_state_rdata;
  assign upd_occupancy = upd_state.count - deq_count_enq_rdata;
  assign upd_sub = upd_state.count[0];
  assign upd_link_we = upd_valid_r && upd_occupancy >= desc_cnt_t'(2);
  assign upd_link_addr = upd_state.tail[upd_sub];
  assign upd_activate = upd_valid_r && upd_occupancy == '0;

  always_comb begin
    upd_state_new = upd_state;
    upd_state_new.count = upd_state.count + 1'b1;
    upd_state_new.tail[upd_sub] = upd_new_r.desc;
    for (int sub = 0; sub < 2; sub++) begin
      upd_first_we[sub] = upd_valid_r && !upd_link_we && upd_sub == sub[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
      link_we_r    <= 1'b0;
    end else begin
      last_valid_r <= upd_valid_r;
      link_we_r    <= upd_link_we;
    end
  end

  always_ff @(posedge i_clk) begin
    if (upd_valid_r) begin
      last_qid_r   <= upd_qid_r;
      last_new_r   <= upd_new_r;
      last_state_r <= upd_state_new;
    end
    if (upd_link_we) begin
      link_waddr_r <= upd_link_addr;
      link_wdata_r <= upd_new_r;
    end
  end

  gtm_ram_1r1w #(
      .DEPTH(NUM_DESCS),
      .WIDTH($bits(link_t))
  ) u_link (
      .i_clk  (i_clk),
      .i_re   (pop_fire),
      .i_raddr(desc_addr(peek_head.desc)),
      .o_rdata(link_rdata),
      .i_we   (upd_link_we),
      .i_waddr(desc_addr(upd_link_addr)),
      .i_wdata(upd_new_r)
  );

  // Enqueue side RAMs, read at peek
  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(DESC_CNT_W)
  ) u_enq_count_peek (
      .i_clk  (i_clk),
      .i_re   (peek_valid),
      .i_raddr(queue_addr(peek_qid)),
      .o_rdata(enq_count_peek_rdata),
      .i_we   (init_r || upd_valid_r),
      .i_waddr(init_r ? init_addr_r : queue_addr(upd_qid_r)),
      .i_wdata(init_r ? '0 : upd_state_new.count)
  );

  for (genvar sub = 0; sub < 2; sub++) begin : g_sub
    gtm_ram_1r1w #(
        .DEPTH(NUM_QUEUES),
        .WIDTH($bits(link_t))
    ) u_first (
        .i_clk  (i_clk),
        .i_re   (peek_valid),
        .i_raddr(queue_addr(peek_qid)),
        .o_rdata(first_rdata[sub]),
        .i_we   (upd_first_we[sub]),
        .i_waddr(queue_addr(upd_qid_r)),
        .i_wdata(upd_new_r)
    );

    // Dequeue side heads
    gtm_ram_1r1w #(
        .DEPTH(NUM_QUEUES),
        .WIDTH($bits(head_t))
    ) u_head (
        .i_clk  (i_clk),
        .i_re   (peek_valid),
        .i_raddr(queue_addr(peek_qid)),
        .o_rdata(head_rdata[sub]),
        .i_we   (init_r || (refill_valid_r && refill_sub_r == sub[0])),
        .i_waddr(init_r ? init_addr_r : queue_addr(refill_qid_r)),
        .i_wdata(init_r ? '0 : refill_head_r)
    );
  end

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(DESC_CNT_W)
  ) u_deq_count_peek (
      .i_clk  (i_clk),
      .i_re   (peek_valid),
      .i_raddr(queue_addr(peek_qid)),
      .o_rdata(deq_count_peek_rdata),
      .i_we   (init_r || pop_fire),
      .i_waddr(init_r ? init_addr_r : queue_addr(peek_qid_r)),
      .i_wdata(init_r ? '0 : deq_count_peek_rdata + 1'b1)
  );

  // Activations and moves, in stream order
  always_comb begin
    act_push_data.op   = upd_move_r ? ACT_MOVE : ACT_QUEUE;
    act_push_data.qid  = upd_qid_r;
    act_push_data.port = upd_port_r;
    act_push_data.cls  = upd_cls_r;
  end

  assign act_push = upd_activate || upd_move_r;

  gtm_fifo #(
      .DEPTH(ACT_FIFO_DEPTH),
      .WIDTH($bits(act_t))
  ) u_act_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (act_push),
      .i_data (act_push_data),
      .o_full (act_full),
      .i_pop  (act_pop),
      .o_data (o_act),
      .o_empty(act_empty),
      .o_count(act_count)
  );

  assign o_act_valid = !act_empty;

  // Peek. The RAMs hold every enqueue accepted up to two cycles before the
  // peek; the last two and the one in this cycle are counted from the
  // pipeline. A packet not yet in the RAMs is taken from the pipeline too.
  // A held slot carries the flush peek, which no scheduler peek can meet.
  assign peek_valid = i_peek_valid || flush_hold;
  assign peek_qid = flush_hold ? o_frozen_qid : i_peek_qid;

  always_ff @(posedge i_clk) begin
    if (peek_valid) begin
      peek_qid_r <= peek_qid;
    end
  end

  assign peek_sub = deq_count_peek_rdata[0];
  assign peek_stored = enq_count_peek_rdata - deq_count_peek_rdata;
  assign peek_in_ram = enq_count_peek_rdata != deq_count_peek_rdata;
  assign hit_last = last_valid_r && last_qid_r == peek_qid_r;
  assign hit_upd = upd_valid_r && upd_qid_r == peek_qid_r;
  assign hit_now = enq_packet && i_enq.qid == peek_qid_r;
  assign peek_hits = 2'(hit_last) + 2'(hit_upd) + 2'(hit_now);

  always_comb begin
    if (peek_in_ram) begin
      peek_head = head_rdata[peek_sub].refilled ? head_rdata[peek_sub].head : first_rdata[peek_sub];
    end else begin
      peek_head = hit_last ? last_new_r : hit_upd ? upd_new_r : '{desc_head, i_enq.desc.length};
    end
  end

  // Occupancy before the pop, against one, two and three
  always_comb begin
    peek_present = 1'b1;
    peek_more = 1'b1;
    peek_refill = 1'b1;
    case (peek_stored)
      desc_cnt_t'(0): begin
        peek_present = peek_hits >= 2'd1;
        peek_more = peek_hits >= 2'd2;
        peek_refill = peek_hits >= 2'd3;
      end
      desc_cnt_t'(1): begin
        peek_more   = peek_hits >= 2'd1;
        peek_refill = peek_hits >= 2'd2;
      end
      desc_cnt_t'(2): begin
        peek_refill = peek_hits >= 2'd1;
      end
      default: ;
    endcase
  end

  assign o_peek_len = peek_head.length;
  assign o_peek_more = peek_more;
  assign o_peek_present = peek_present;

  // Pop commit. A flush peek discards the head while it is still ahead of
  // the barrier, and the scheduler pops nothing of a frozen queue.
  assign pop_fire = i_pop_valid || flush_discard;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_flush_r <= 1'b0;
    end else begin
      out_valid_r <= pop_fire;
      out_flush_r <= flush_discard;
    end
  end

  // A flush can leave an empty queue listed, and a packet accepted in its pop
  // cycle is then the head. The descriptor RAM misses that write, so the
  // descriptor is kept here.
  logic  out_new_r;
  desc_t out_new_desc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_new_r <= 1'b0;
    end else begin
      out_new_r <= pop_fire && !peek_in_ram && !hit_last && !hit_upd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop_fire) begin
      out_qid_r    <= peek_qid_r;
      out_sub_r    <= peek_sub;
      out_refill_r <= peek_refill;
      out_desc_r   <= peek_head.desc;
      out_new_desc_r <= i_enq.desc;
    end
  end

  assign o_pop_desc_valid = out_valid_r && !out_flush_r;
  assign o_pop_desc = out_new_r ? out_new_desc_r : desc_rdata;

  // Flush and delete barriers
  assign flush_push = out_valid_r && out_flush_r;

  gtm_queue_flush u_flush (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_barrier_valid    (upd_flush_r),
      .i_barrier_qid      (upd_qid_r),
      .i_barrier_until    (upd_state.count),
      .i_deq_count        (deq_count_peek_rdata),
      .o_hold             (flush_hold),
      .o_discard          (flush_discard),
      .i_discard_out      (out_flush_r),
      .i_discard_valid    (flush_push),
      .i_discard_qid      (out_qid_r),
      .i_discard_desc     (o_pop_desc),
      .o_frozen_valid     (o_frozen_valid),
      .o_frozen_qid       (o_frozen_qid),
      .o_pick_hold        (o_pick_hold),
      .o_flush_chain_valid(o_flush_chain_valid),
      .o_flush_chain      (o_flush_chain),
      .i_flush_chain_ready(i_flush_chain_ready),
      .o_flush_rel_valid  (o_flush_rel_valid),
      .o_flush_rel        (o_flush_rel),
      .i_flush_rel_ready  (i_flush_rel_ready),
      .o_flush_copy_valid (o_flush_copy_valid),
      .o_flush_copy       (o_flush_copy),
      .i_flush_copy_ready (i_flush_copy_ready),
      .o_flush_drop_valid (o_flush_drop_valid),
      .o_flush_drop_qid   (o_flush_drop_qid),
      .i_flush_drop_ready (i_flush_drop_ready),
      .o_flush_done       (o_flush_done),
      .o_flush_egr_hold   (o_flush_egr_hold),
      .o_flush_rel_first  (o_flush_rel_first)
  );

  // Refill. The link of the popped packet may have been written in the pop
  // cycle or the one after, too late for the RAM read.
  always_comb begin
    refill_next = link_rdata;
    if (link_we_r && link_waddr_r == out_desc_r) begin
      refill_next = link_wdata_r;
    end
    if (upd_link_we && upd_link_addr == out_desc_r) begin
      refill_next = upd_new_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refill_valid_r <= 1'b0;
    end else begin
      refill_valid_r <= out_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_valid_r) begin
      refill_qid_r           <= out_qid_r;
      refill_sub_r           <= out_sub_r;
      refill_head_r.refilled <= out_refill_r;
      refill_head_r.head     <= refill_next;
    end
  end

  assign o_init_done = init_done_r;

  // Read by the checks below alone, and the tag by nothing here
  logic unused_signals;

  assign unused_signals = ^{i_enq.tag, desc_free_count, act_full};

`ifndef SYNTHESIS
  // Stream and scheduler rules
  a_pick_hold_keeps_scheduler_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pick_hold |-> !i_peek_valid);

  a_one_flush_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enq_flush |-> !o_frozen_valid);

  a_discard_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_discard |-> peek_present);

  a_enq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid && !o_enq_ready |=> i_enq_valid && $stable(
      i_enq
  ));

  a_act_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_act_valid && !i_act_ready |=> o_act_valid && $stable(
      o_act
  ));

  a_act_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_push |-> !act_full);

  a_no_peek_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !i_peek_valid);

  a_pop_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_valid |-> peek_present);

  a_enq_qid_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid |-> 32'(i_enq.qid) < NUM_QUEUES);

  a_peek_qid_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_peek_valid |-> 32'(i_peek_qid) < NUM_QUEUES);

  // RAM write ports: the initialization walk has each one to itself
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_r |-> !upd_valid_r && !pop_fire && !refill_valid_r && !upd_move_r && !upd_flush_r);

  // Descriptor pool conservation
  int held_descs;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_descs <= 0;
    end else begin
      held_descs <= held_descs + int'(enq_packet) - int'(out_valid_r);
    end
  end

  a_pool_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(desc_free_count) + held_descs == NUM_DESCS);

  // Shadow occupancy per queue, counted at accept and at pop commit
  int shadow_count[NUM_QUEUES];
  int shadow_at_accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        shadow_count[queue] <= 0;
      end
    end else if (enq_packet && pop_fire && i_enq.qid == peek_qid_r) begin
      shadow_count[queue_addr(peek_qid_r)] <= shadow_count[queue_addr(peek_qid_r)];
    end else begin
      if (enq_packet) begin
        shadow_count[queue_addr(i_enq.qid)] <= shadow_count[queue_addr(i_enq.qid)] + 1;
      end
      if (pop_fire) begin
        shadow_count[queue_addr(peek_qid_r)] <= shadow_count[queue_addr(peek_qid_r)] - 1;
      end
    end
  end

  // An enqueue is ordered before a pop of the same cycle
  always_ff @(posedge i_clk) begin
    if (enq_packet) begin
      shadow_at_accept <= shadow_count[queue_addr(i_enq.qid)];
    end
  end

  a_activate_only_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_valid_r |-> upd_activate == (shadow_at_accept == 0));

  a_shadow_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_fire |-> shadow_count[queue_addr(
      peek_qid_r
  )] + int'(hit_now) >= 1);

  // Shadow lists, kept at accept and at the pop's output stage. Every pop
  // must take its queue's oldest descriptor, a refill must find the one two
  // behind it, and an accepted descriptor must be in no list.
  int   list_length[NUM_QUEUES];
  int   list_head  [NUM_QUEUES];
  int   list_tail  [NUM_QUEUES];
  int   list_next  [NUM_DESCS];
  logic listed     [NUM_DESCS];
  int   enq_queue;
  int   out_queue;
  int   out_desc;

  assign enq_queue = int'(queue_addr(i_enq.qid));
  assign out_queue = int'(queue_addr(out_qid_r));
  assign out_desc  = int'(desc_addr(out_desc_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        list_length[queue] <= 0;
      end
      for (int desc = 0; desc < NUM_DESCS; desc++) begin
        listed[desc] <= 1'b0;
      end
    end else begin
      if (out_valid_r) begin
        listed[out_desc] <= 1'b0;
        list_head[out_queue] <= list_next[list_head[out_queue]];
        if (!(enq_packet && enq_queue == out_queue)) begin
          list_length[out_queue] <= list_length[out_queue] - 1;
        end
      end
      if (enq_packet) begin
        listed[desc_addr(desc_head)] <= 1'b1;
        list_tail[enq_queue] <= int'(desc_addr(desc_head));
        if (list_length[enq_queue] != 0) begin
          list_next[list_tail[enq_queue]] <= int'(desc_addr(desc_head));
        end
        if (list_length[enq_queue] == 0 || (out_valid_r && out_queue == enq_queue
            && list_length[enq_queue] == 1)) begin
          list_head[enq_queue] <= int'(desc_addr(desc_head));
        end
        if (!(out_valid_r && out_queue == enq_queue)) begin
          list_length[enq_queue] <= list_length[enq_queue] + 1;
        end
      end
    end
  end

  a_list_new_desc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enq_packet |-> !listed[desc_addr(
      desc_head
  )]);

  a_list_pop_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r |-> list_length[out_queue] > 0 && listed[out_desc]
      && out_desc == list_head[out_queue]);

  a_list_refill_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r && out_refill_r |-> list_length[out_queue] > 2
      && int'(desc_addr(refill_next.desc)) == list_next[list_next[out_desc]]);
`endif

endmodule
