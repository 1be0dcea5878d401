// Formal harness of the queue manager's descriptor lists
module queue_lists_formal
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4,
    parameter int NUM_DESCS  = 16,
    parameter bit BARRIERS   = 1'b1,
    parameter bit INDUCTION  = 1'b0
) (
    input logic i_clk,
    input logic i_enq_valid,
    input enq_t i_enq,
    input logic i_act_ready,
    input logic i_peek_valid,
    input qid_t i_peek_qid,
    input logic i_pop_valid,
    input logic i_flush_chain_ready,
    input logic i_flush_rel_ready,
    input logic i_flush_copy_ready,
    input logic i_flush_drop_ready
);

  localparam int QUEUE_W = $clog2(NUM_QUEUES);
  localparam int INDEX_W = $clog2(NUM_DESCS);
  localparam int SLOT_CNT_W = INDEX_W + 1;

  typedef logic [DESC_CNT_W-1:0] desc_cnt_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [SLOT_CNT_W-1:0] slot_cnt_t;

  // Layout of the queue manager's RAM words
  typedef struct packed {
    desc_idx_t desc;
    len_t      length;
  } link_t;

  typedef struct packed {
    desc_cnt_t       count;
    desc_idx_t [1:0] tail;
  } enq_state_t;

  typedef struct packed {
    logic  refilled;
    link_t head;
  } head_t;

  // Reset in the first cycle only
  logic rst_n_r = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
  end

  logic       enq_ready;
  logic       act_valid;
  act_t       act;
  len_t       peek_len;
  logic       peek_more;
  logic       peek_present;
  logic       pop_desc_valid;
  desc_t      pop_desc;
  logic       frozen_valid;
  qid_t       frozen_qid;
  logic       pick_hold;
  logic       flush_chain_valid;
  chain_t     flush_chain;
  logic       flush_rel_valid;
  rel_t       flush_rel;
  logic       flush_copy_valid;
  copy_done_t flush_copy;
  logic       flush_drop_valid;
  qid_t       flush_drop_qid;
  logic       flush_done;
  logic       flush_egr_hold;
  logic       flush_rel_first;
  logic       init_done;

  gtm_queue_manager #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_DESCS (NUM_DESCS)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n_r),
      .i_enq_valid        (i_enq_valid),
      .i_enq              (i_enq),
      .o_enq_ready        (enq_ready),
      .o_act_valid        (act_valid),
      .o_act              (act),
      .i_act_ready        (i_act_ready),
      .i_peek_valid       (i_peek_valid),
      .i_peek_qid         (i_peek_qid),
      .o_peek_len         (peek_len),
      .o_peek_more        (peek_more),
      .o_peek_present     (peek_present),
      .i_pop_valid        (i_pop_valid),
      .o_pop_desc_valid   (pop_desc_valid),
      .o_pop_desc         (pop_desc),
      .o_frozen_valid     (frozen_valid),
      .o_frozen_qid       (frozen_qid),
      .o_pick_hold        (pick_hold),
      .o_flush_chain_valid(flush_chain_valid),
      .o_flush_chain      (flush_chain),
      .i_flush_chain_ready(i_flush_chain_ready),
      .o_flush_rel_valid  (flush_rel_valid),
      .o_flush_rel        (flush_rel),
      .i_flush_rel_ready  (i_flush_rel_ready),
      .o_flush_copy_valid (flush_copy_valid),
      .o_flush_copy       (flush_copy),
      .i_flush_copy_ready (i_flush_copy_ready),
      .o_flush_drop_valid (flush_drop_valid),
      .o_flush_drop_qid   (flush_drop_qid),
      .i_flush_drop_ready (i_flush_drop_ready),
      .o_flush_done       (flush_done),
      .o_flush_egr_hold   (flush_egr_hold),
      .o_flush_rel_first  (flush_rel_first),
      .o_init_done        (init_done)
  );

  logic enq_packet;
  logic enq_barrier;
  logic out_valid;
  index_t out_desc;
  logic [QUEUE_W-1:0] out_queue;
  logic [QUEUE_W-1:0] enq_queue;
  index_t new_desc;

  assign enq_packet = i_enq_valid && enq_ready && i_enq.op == ENQ_PACKET;
  assign enq_barrier = i_enq_valid && (i_enq.op == ENQ_FLUSH || i_enq.op == ENQ_DELETE);
  assign out_valid = u_dut.out_valid_r;
  assign out_desc = index_t'(u_dut.out_desc_r);
  assign out_queue = QUEUE_W'(u_dut.out_qid_r);
  assign enq_queue = QUEUE_W'(i_enq.qid);
  assign new_desc = index_t'(u_dut.desc_head);

  // Peek of the cycle before, the scheduler's or the flush's own
  logic peek_valid_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      peek_valid_r <= 1'b0;
    end else begin
      peek_valid_r <= u_dut.peek_valid;
    end
  end

  // Queues in the scheduler's lists: from the activation it takes to the pop
  // that finds no more packets, or to a peek that finds none at all
  logic [NUM_QUEUES-1:0] active_r;
  logic                  sched_peek_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      active_r <= '0;
      sched_peek_r <= 1'b0;
    end else begin
      sched_peek_r <= i_peek_valid;
      if ((i_pop_valid && !peek_more) || (sched_peek_r && !peek_present)) begin
        active_r[QUEUE_W'(u_dut.peek_qid_r)] <= 1'b0;
      end
      if (act_valid && i_act_ready && act.op == ACT_QUEUE) begin
        active_r[QUEUE_W'(act.qid)] <= 1'b1;
      end
    end
  end

  // Stream and scheduler rules, as the queue manager's own assertions state
  // them. The scheduler peeks only the queues in its lists, and flushes and
  // deletes come only with BARRIERS set.
  always_comb begin
    if (rst_n_r) begin
      assume (!i_enq_valid || 32'(i_enq.qid) < NUM_QUEUES);
      assume (!enq_barrier || (BARRIERS && !frozen_valid && !u_dut.upd_flush_r));
      assume (!i_peek_valid || (init_done && !u_dut.flush_hold && 32'(i_peek_qid) < NUM_QUEUES
          && active_r[QUEUE_W'(i_peek_qid)]));
      assume (!(i_peek_valid && peek_valid_r && !(frozen_valid && i_peek_qid == frozen_qid)
          && i_peek_qid == u_dut.peek_qid_r));
      assume (!i_pop_valid || (peek_valid_r && peek_present
          && !(frozen_valid && u_dut.peek_qid_r == frozen_qid) && !u_dut.u_flush.flush_peek_r));
    end
  end

  // Shadow lists: the descriptors of each queue in enqueue order, and the
  // descriptors held in lists or in the pop pipeline
  index_t    slot_r   [NUM_QUEUES][NUM_DESCS];
  slot_cnt_t length_r [NUM_QUEUES];
  logic      [NUM_DESCS-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      held_r <= '0;
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        length_r[queue] <= '0;
      end
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (out_valid && out_queue == QUEUE_W'(queue)) begin
          for (int slot = 0; slot < NUM_DESCS - 1; slot++) begin
            slot_r[queue][slot] <= slot_r[queue][slot+1];
          end
          if (enq_packet && enq_queue == QUEUE_W'(queue)) begin
            slot_r[queue][length_r[queue]-1'b1] <= new_desc;
          end else begin
            length_r[queue] <= length_r[queue] - 1'b1;
          end
        end else if (enq_packet && enq_queue == QUEUE_W'(queue)) begin
          slot_r[queue][length_r[queue]] <= new_desc;
          length_r[queue] <= length_r[queue] + 1'b1;
        end
      end
      if (out_valid) begin
        held_r[out_desc] <= 1'b0;
      end
      if (enq_packet) begin
        held_r[new_desc] <= 1'b1;
      end
    end
  end

  // Lists as the RAMs hold them, walked from each sub-list's head
  enq_state_t enq_state [NUM_QUEUES];
  desc_cnt_t  deq_count [NUM_QUEUES];
  desc_cnt_t  occupancy [NUM_QUEUES];
  head_t      head_word [NUM_QUEUES][2];
  link_t      first_word[NUM_QUEUES][2];
  link_t      link_word [NUM_DESCS];
  logic       lists_ok;
  logic       copies_ok;
  desc_idx_t  walk;
  int         offset;

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      enq_state[queue] = u_dut.u_enq_state.g_array.mem_r[queue];
      deq_count[queue] = u_dut.u_deq_count_peek.g_array.mem_r[queue];
      occupancy[queue] = enq_state[queue].count - deq_count[queue];
      head_word[queue][0] = u_dut.g_sub[0].u_head.g_array.mem_r[queue];
      head_word[queue][1] = u_dut.g_sub[1].u_head.g_array.mem_r[queue];
      first_word[queue][0] = u_dut.g_sub[0].u_first.g_array.mem_r[queue];
      first_word[queue][1] = u_dut.g_sub[1].u_first.g_array.mem_r[queue];
    end
    for (int desc = 0; desc < NUM_DESCS; desc++) begin
      link_word[desc] = u_dut.u_link.g_array.mem_r[desc];
    end
  end

  // Every sub-list holds exactly its shadow entries in order, from its head
  // to its tail, which rules out a cycle, a lost entry and a shared one
  always_comb begin
    lists_ok = 1'b1;
    copies_ok = 1'b1;
    walk = '0;
    offset = 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      copies_ok = copies_ok
          && u_dut.u_enq_count_peek.g_array.mem_r[queue] == enq_state[queue].count
          && u_dut.u_deq_count_enq.g_array.mem_r[queue] == deq_count[queue];
      lists_ok = lists_ok && 32'(occupancy[queue]) == 32'(length_r[queue]);
      for (int sub = 0; sub < 2; sub++) begin
        walk = head_word[queue][sub].refilled ? head_word[queue][sub].head.desc
            : first_word[queue][sub].desc;
        offset = int'(sub[0] ^ deq_count[queue][0]);
        for (int step = 0; step < NUM_DESCS / 2; step++) begin
          if (offset + 2 * step < int'(length_r[queue])) begin
            lists_ok = lists_ok && walk == desc_idx_t'(slot_r[queue][offset+2*step]);
            if (offset + 2 * step + 2 >= int'(length_r[queue])) begin
              lists_ok = lists_ok && enq_state[queue].tail[sub] == walk;
            end
            walk = link_word[index_t'(walk)].desc;
          end
        end
      end
    end
  end

  logic quiet;
  logic [SLOT_CNT_W:0] held_count;

  assign quiet = init_done && !u_dut.upd_valid_r && !u_dut.out_valid_r && !u_dut.refill_valid_r;

  always_comb begin
    held_count = '0;
    for (int desc = 0; desc < NUM_DESCS; desc++) begin
      held_count = held_count + (SLOT_CNT_W + 1)'(held_r[desc]);
    end
  end

  // The same lists in every cycle, with the writes still in the pipeline
  // applied: the enqueue update, the pop output stage and the refill write.
  // These and the free list's invariants below make the proof inductive.
  logic       upd_sub;
  desc_cnt_t  count_now [NUM_QUEUES];
  desc_cnt_t  deq_now   [NUM_QUEUES];
  slot_cnt_t  length_now[NUM_QUEUES];
  desc_idx_t  tail_now  [NUM_QUEUES][2];
  head_t      head_now  [NUM_QUEUES][2];
  link_t      first_now [NUM_QUEUES][2];
  link_t      link_now  [NUM_DESCS];
  logic       pipe_ok;
  logic       counts_ok;
  logic       tails_ok;
  int         skip;

  assign upd_sub = u_dut.upd_state.count[0];

  always_comb begin
    for (int desc = 0; desc < NUM_DESCS; desc++) begin
      link_now[desc] = link_word[desc];
      if (u_dut.upd_link_we && index_t'(u_dut.upd_link_addr) == index_t'(desc)) begin
        link_now[desc] = u_dut.upd_new_r;
      end
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      count_now[queue] = enq_state[queue].count;
      deq_now[queue] = deq_count[queue];
      length_now[queue] = length_r[queue];
      for (int sub = 0; sub < 2; sub++) begin
        tail_now[queue][sub] = enq_state[queue].tail[sub];
        head_now[queue][sub] = head_word[queue][sub];
        first_now[queue][sub] = first_word[queue][sub];
        if (u_dut.upd_first_we[sub] && QUEUE_W'(u_dut.upd_qid_r) == QUEUE_W'(queue)) begin
          first_now[queue][sub] = u_dut.upd_new_r;
        end
        if (u_dut.refill_valid_r && QUEUE_W'(u_dut.refill_qid_r) == QUEUE_W'(queue)
            && u_dut.refill_sub_r == sub[0]) begin
          head_now[queue][sub] = u_dut.refill_head_r;
        end
        if (out_valid && out_queue == QUEUE_W'(queue) && u_dut.out_sub_r == sub[0]) begin
          head_now[queue][sub] = '{refilled: u_dut.out_refill_r, head: u_dut.refill_next};
        end
      end
      if (u_dut.upd_valid_r && QUEUE_W'(u_dut.upd_qid_r) == QUEUE_W'(queue)) begin
        count_now[queue] = count_now[queue] + 1'b1;
        tail_now[queue][upd_sub] = u_dut.upd_new_r.desc;
      end
      if (out_valid && out_queue == QUEUE_W'(queue)) begin
        length_now[queue] = length_now[queue] - 1'b1;
      end
    end
  end

  always_comb begin
    pipe_ok = 1'b1;
    counts_ok = 1'b1;
    tails_ok = 1'b1;
    walk = '0;
    offset = 0;
    skip = 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      skip = int'(out_valid && out_queue == QUEUE_W'(queue));
      counts_ok = counts_ok && 32'(length_r[queue]) <= NUM_DESCS
          && 32'(length_r[queue]) >= skip
          && count_now[queue] - deq_now[queue] == desc_cnt_t'(length_now[queue])
          && u_dut.u_enq_count_peek.g_array.mem_r[queue] == enq_state[queue].count
          && u_dut.u_deq_count_enq.g_array.mem_r[queue] == deq_count[queue];
      for (int sub = 0; sub < 2; sub++) begin
        walk = head_now[queue][sub].refilled ? head_now[queue][sub].head.desc
            : first_now[queue][sub].desc;
        offset = int'(sub[0] ^ deq_now[queue][0]);
        if (offset >= int'(length_now[queue])) begin
          pipe_ok = pipe_ok && !head_now[queue][sub].refilled;
        end
        for (int step = 0; step < NUM_DESCS / 2; step++) begin
          if (offset + 2 * step < int'(length_now[queue])) begin
            pipe_ok = pipe_ok && walk == desc_idx_t'(slot_r[queue][skip+offset+2*step]);
            if (offset + 2 * step + 2 >= int'(length_now[queue])) begin
              tails_ok = tails_ok && tail_now[queue][sub] == walk;
            end
            walk = link_now[index_t'(walk)].desc;
          end
        end
      end
    end
  end

  // Every descriptor in the shadow lists is held, once
  logic shadow_ok;
  logic [NUM_DESCS-1:0] in_lists;

  always_comb begin
    shadow_ok = 1'b1;
    in_lists = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      for (int slot = 0; slot < NUM_DESCS; slot++) begin
        if (slot < int'(length_r[queue])) begin
          shadow_ok = shadow_ok && !in_lists[slot_r[queue][slot]];
          in_lists[slot_r[queue][slot]] = 1'b1;
        end
      end
    end
    shadow_ok = shadow_ok && in_lists == held_r;
  end

  // Queue numbers in the pipeline are in range, and a flush walks only its
  // frozen queue, never past the barrier
  logic       flush_ok;
  desc_cnt_t  flush_ahead;
  logic [QUEUE_W-1:0] flush_queue;

  assign flush_queue = QUEUE_W'(u_dut.u_flush.flush_qid_r);
  assign flush_ahead = u_dut.u_flush.flush_until_r - deq_now[flush_queue];

  always_comb begin
    flush_ok = (!(u_dut.upd_valid_r || u_dut.upd_move_r || u_dut.upd_flush_r)
        || 32'(u_dut.upd_qid_r) < NUM_QUEUES)
        && (!u_dut.last_valid_r || 32'(u_dut.last_qid_r) < NUM_QUEUES)
        && (!peek_valid_r || 32'(u_dut.peek_qid_r) < NUM_QUEUES)
        && (!out_valid || 32'(u_dut.out_qid_r) < NUM_QUEUES)
        && (!u_dut.refill_valid_r || 32'(u_dut.refill_qid_r) < NUM_QUEUES);
    if (u_dut.u_flush.flush_walk_r || u_dut.u_flush.flush_hold_r || u_dut.u_flush.flush_peek_r) begin
      flush_ok = flush_ok && u_dut.u_flush.flush_active_r;
    end
    if (u_dut.upd_flush_r) begin
      flush_ok = flush_ok && !u_dut.u_flush.flush_active_r;
    end
    if (!BARRIERS) begin
      flush_ok = flush_ok && !u_dut.u_flush.flush_active_r && !u_dut.upd_flush_r;
    end
    if (u_dut.u_flush.flush_active_r) begin
      flush_ok = flush_ok && 32'(u_dut.u_flush.flush_qid_r) < NUM_QUEUES
          && flush_ahead <= desc_cnt_t'(length_now[flush_queue]);
    end
  end

  // A queue with packets is in the scheduler's lists or has its activation
  // on the way, exactly once, and without barriers no listed queue is empty
  logic acts_ok;
  logic [2:0] owners[NUM_QUEUES];
  act_t       act_entry[4];

  always_comb begin
    acts_ok = u_dut.u_act_fifo.wr_ptr_r
        == 2'(u_dut.u_act_fifo.rd_ptr_r + 2'(u_dut.u_act_fifo.count_r))
        && u_dut.u_act_fifo.count_r <= 3'd4;
    for (int index = 0; index < 4; index++) begin
      act_entry[index] = u_dut.u_act_fifo.mem_r[index];
      if (3'(2'(2'(index) - u_dut.u_act_fifo.rd_ptr_r)) < u_dut.u_act_fifo.count_r) begin
        acts_ok = acts_ok && 32'(act_entry[index].qid) < NUM_QUEUES;
      end
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      owners[queue] = 3'(active_r[queue]);
      if (u_dut.upd_activate && QUEUE_W'(u_dut.upd_qid_r) == QUEUE_W'(queue)) begin
        owners[queue] = owners[queue] + 1'b1;
      end
      for (int index = 0; index < 4; index++) begin
        if (3'(2'(2'(index) - u_dut.u_act_fifo.rd_ptr_r)) < u_dut.u_act_fifo.count_r
            && act_entry[index].op == ACT_QUEUE
            && QUEUE_W'(act_entry[index].qid) == QUEUE_W'(queue)) begin
          owners[queue] = owners[queue] + 1'b1;
        end
      end
      acts_ok = acts_ok && owners[queue] <= 3'd1
          && (length_now[queue] == '0 || owners[queue] == 3'd1)
          && (BARRIERS || length_now[queue] != '0 || owners[queue] == '0);
    end
  end

  // The initialization walk runs alone, and clears the queues behind it
  logic init_ok;

  always_comb begin
    init_ok = !init_done && held_r == '0 && !u_dut.upd_valid_r && !u_dut.upd_move_r
        && !u_dut.upd_flush_r && !out_valid && !u_dut.refill_valid_r && !peek_valid_r
        && !frozen_valid && !act_valid;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      init_ok = init_ok && length_r[queue] == '0;
      if (queue < int'(u_dut.init_addr_r)) begin
        init_ok = init_ok && enq_state[queue] == '0 && deq_count[queue] == '0
            && u_dut.u_enq_count_peek.g_array.mem_r[queue] == '0
            && u_dut.u_deq_count_enq.g_array.mem_r[queue] == '0
            && head_word[queue][0] == '0 && head_word[queue][1] == '0;
      end
    end
  end

  // Copies of every descriptor in the pool's RAM, its read, its prefetch or
  // its lazy fill, as in the free list's own harness
  localparam int PREFETCH = 4;
  localparam int POOL_W = $clog2(NUM_DESCS + 1);

  logic [3:0] pool_copies[NUM_DESCS];
  logic pool_ok;

  always_comb begin
    pool_ok = 1'b1;
    for (int value = 0; value < NUM_DESCS; value++) begin
      pool_copies[value] = '0;
      for (int index = 0; index < NUM_DESCS; index++) begin
        if (POOL_W'(INDEX_W'(INDEX_W'(index) - u_dut.u_desc_free.rd_ptr_r))
            < u_dut.u_desc_free.ram_count_r) begin
          pool_ok = pool_ok && 32'(u_dut.u_desc_free.u_ram.g_array.mem_r[index]) < NUM_DESCS;
          if (u_dut.u_desc_free.u_ram.g_array.mem_r[index] == DESC_W'(value)) begin
            pool_copies[value] = pool_copies[value] + 1'b1;
          end
        end
      end
      if (u_dut.u_desc_free.read_r && u_dut.u_desc_free.u_ram.g_array.rdata_r == DESC_W'(value)) begin
        pool_copies[value] = pool_copies[value] + 1'b1;
      end
      for (int index = 0; index < PREFETCH; index++) begin
        if (3'(2'(2'(index) - u_dut.u_desc_free.u_prefetch.rd_ptr_r))
            < u_dut.u_desc_free.u_prefetch.count_r) begin
          pool_ok = pool_ok && 32'(u_dut.u_desc_free.u_prefetch.mem_r[index]) < NUM_DESCS;
          if (u_dut.u_desc_free.u_prefetch.mem_r[index] == DESC_W'(value)) begin
            pool_copies[value] = pool_copies[value] + 1'b1;
          end
        end
      end
      if (u_dut.u_desc_free.fresh_valid && POOL_W'(value) >= u_dut.u_desc_free.fill_index_r) begin
        pool_copies[value] = pool_copies[value] + 1'b1;
      end
      pool_ok = pool_ok && pool_copies[value] == (held_r[value] ? 4'd0 : 4'd1);
    end
    pool_ok = pool_ok && (!u_dut.u_desc_free.read_r
        || 32'(u_dut.u_desc_free.u_ram.g_array.rdata_r) < NUM_DESCS)
        && u_dut.u_desc_free.wr_ptr_r
        == INDEX_W'(u_dut.u_desc_free.rd_ptr_r + INDEX_W'(u_dut.u_desc_free.ram_count_r))
        && u_dut.u_desc_free.ram_count_r <= NUM_DESCS
        && u_dut.u_desc_free.u_prefetch.wr_ptr_r
        == 2'(u_dut.u_desc_free.u_prefetch.rd_ptr_r + 2'(u_dut.u_desc_free.u_prefetch.count_r))
        && 32'(u_dut.u_desc_free.u_prefetch.count_r) + 32'(u_dut.u_desc_free.read_r) <= PREFETCH
        && u_dut.u_desc_free.fill_index_r <= NUM_DESCS
        && 32'(u_dut.u_desc_free.count_r) == 32'(u_dut.u_desc_free.ram_count_r)
        + 32'(u_dut.u_desc_free.read_r) + 32'(u_dut.u_desc_free.u_prefetch.count_r)
        + (u_dut.u_desc_free.fresh_valid ? NUM_DESCS - 32'(u_dut.u_desc_free.fill_index_r) : 0);
  end

  always_comb begin
    if (rst_n_r) begin
      // A descriptor is allocated only while no list holds it
      a_new_desc_free : assert (!enq_packet || (32'(u_dut.desc_head) < NUM_DESCS
          && !held_r[new_desc]));

      // Every pop takes the head of its queue, in enqueue order
      a_pop_in_order : assert (!out_valid || (length_r[out_queue] != '0
          && u_dut.out_desc_r == desc_idx_t'(slot_r[out_queue][0])));

      // Descriptors in the pool and in the lists add up to the total
      a_pool_total : assert (!init_done || 32'(u_dut.desc_free_count) + 32'(held_count)
          == NUM_DESCS);

      // Lists, tails and counters agree with the shadow between updates
      a_lists : assert (!quiet || lists_ok);
      a_counter_copies : assert (!quiet || copies_ok);
    end
  end

  // Invariants that make the proof inductive, left out of the bounded one
  // to save its solver time
  if (INDUCTION) begin : g_induction
    always_comb begin
      if (rst_n_r) begin
        a_counts_in_flight : assert (u_dut.init_r || counts_ok);
        a_lists_in_flight : assert (u_dut.init_r || pipe_ok);
        a_tails_in_flight : assert (u_dut.init_r || tails_ok);
        a_shadow_held : assert (shadow_ok);
        a_pool_copies : assert (pool_ok);
        a_flush_walk : assert (flush_ok);
        a_activations : assert (acts_ok);
        a_init_walk : assert (!u_dut.init_r || init_ok);
      end
    end
  end

endmodule
