// Formal harness of the queue manager's descriptor lists
module queue_lists_formal
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4,
    parameter int NUM_DESCS  = 16
) (
    input logic i_clk,
    input logic i_enq_valid,
    input enq_t i_enq,
    input logic i_act_ready,
    input logic i_peek_valid,
    input qid_t i_peek_qid,
    input logic i_pop_valid,
    input qid_t i_pop_qid,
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
      .i_pop_qid          (i_pop_qid),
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

  // Queues in the scheduler's lists: from the activation it takes to the pop
  // that finds no more packets
  logic [NUM_QUEUES-1:0] active_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      active_r <= '0;
    end else begin
      if (i_pop_valid && !peek_more) begin
        active_r[QUEUE_W'(i_pop_qid)] <= 1'b0;
      end
      if (act_valid && i_act_ready && act.op == ACT_QUEUE) begin
        active_r[QUEUE_W'(act.qid)] <= 1'b1;
      end
    end
  end

  // Stream and scheduler rules, as the queue manager's own assertions state
  // them. The scheduler peeks only the queues in its lists.
  always_comb begin
    if (rst_n_r) begin
      assume (!i_enq_valid || 32'(i_enq.qid) < NUM_QUEUES);
      assume (!enq_barrier || (!frozen_valid && !u_dut.upd_flush_r));
      assume (!i_peek_valid || (init_done && !u_dut.flush_hold && 32'(i_peek_qid) < NUM_QUEUES
          && active_r[QUEUE_W'(i_peek_qid)]));
      assume (!(i_peek_valid && u_dut.peek_valid_r && !(frozen_valid && i_peek_qid == frozen_qid)
          && i_peek_qid == u_dut.peek_qid_r));
      assume (!i_pop_valid || (u_dut.peek_valid_r && i_pop_qid == u_dut.peek_qid_r
          && peek_present && !(frozen_valid && i_pop_qid == frozen_qid) && !u_dut.flush_peek));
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

endmodule
