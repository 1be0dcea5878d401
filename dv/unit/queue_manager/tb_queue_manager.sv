// Unit testbench of the queue manager, against a model of per-queue FIFOs
module tb_queue_manager;
  import gtm_pkg::*;

  localparam int NUM_QUEUES = 4096;
  localparam int NUM_DESCS = 16384;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int DRAIN_CYCLES = 200_000;
  localparam int RATE_QUEUES = 1024;
  localparam int RATE_WARMUP = 4_000;
  localparam int RATE_WINDOW = 40_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit   reset_request = 1'b1;

  always #1 clk = !clk;

  // Device under test
  logic  enq_valid;
  enq_t  enq;
  logic  enq_ready;
  logic  act_valid;
  act_t  act;
  logic  act_ready;
  logic  peek_valid;
  qid_t  peek_qid;
  len_t  peek_len;
  logic  peek_more;
  logic  peek_present;
  logic  pop_valid;
  qid_t  pop_qid;
  logic  pop_desc_valid;
  desc_t pop_desc;
  logic  init_done;
  logic  frozen_valid;
  qid_t  frozen_qid;
  logic  pick_hold;
  logic  flush_chain_valid;
  chain_t flush_chain;
  logic  flush_chain_ready;
  logic  flush_rel_valid;
  rel_t  flush_rel;
  logic  flush_rel_ready;
  logic  flush_done;
  logic  flush_copy_valid;
  copy_done_t flush_copy;
  logic  flush_copy_ready;
  logic  flush_drop_valid;
  qid_t  flush_drop_qid;
  logic  flush_drop_ready;
  logic  flush_egr_hold;
  logic  flush_rel_first;

  gtm_queue_manager #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_DESCS (NUM_DESCS)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_enq_valid     (enq_valid),
      .i_enq           (enq),
      .o_enq_ready     (enq_ready),
      .o_act_valid     (act_valid),
      .o_act           (act),
      .i_act_ready     (act_ready),
      .i_peek_valid    (peek_valid),
      .i_peek_qid      (peek_qid),
      .o_peek_len      (peek_len),
      .o_peek_more     (peek_more),
      .o_peek_present  (peek_present),
      .i_pop_valid     (pop_valid),
      .o_pop_desc_valid(pop_desc_valid),
      .o_pop_desc      (pop_desc),
      .o_frozen_valid  (frozen_valid),
      .o_frozen_qid    (frozen_qid),
      .o_pick_hold     (pick_hold),
      .o_flush_chain_valid(flush_chain_valid),
      .o_flush_chain   (flush_chain),
      .i_flush_chain_ready(flush_chain_ready),
      .o_flush_rel_valid(flush_rel_valid),
      .o_flush_rel     (flush_rel),
      .i_flush_rel_ready(flush_rel_ready),
      .o_flush_copy_valid(flush_copy_valid),
      .o_flush_copy    (flush_copy),
      .i_flush_copy_ready(flush_copy_ready),
      .o_flush_drop_valid(flush_drop_valid),
      .o_flush_drop_qid(flush_drop_qid),
      .i_flush_drop_ready(flush_drop_ready),
      .o_flush_done    (flush_done),
      .o_flush_egr_hold(flush_egr_hold),
      .o_flush_rel_first(flush_rel_first),
      .o_init_done     (init_done)
  );

  // Peeks and pops against the peek before and the flush
  gtm_queue_pops u_pops_check (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_peek_valid   (peek_valid),
      .i_peek_qid     (peek_qid),
      .i_slot_peek    (dut.peek_valid),
      .i_last_peek_qid(dut.peek_qid_r),
      .i_pop_valid    (pop_valid),
      .i_pop_qid      (pop_qid),
      .i_frozen_valid (frozen_valid),
      .i_frozen_qid   (frozen_qid),
      .i_flush_peek   (dut.u_flush.flush_peek_r)
  );

  // Model: queued descriptors, scheduler membership, expected activations.
  // A queue emptied by a flush stays listed until its next peek finds it
  // empty, as in the scheduler.
  desc_t model_queue[NUM_QUEUES][$];
  bit in_sched[NUM_QUEUES];
  bit listed[NUM_QUEUES];
  bit flushed[NUM_QUEUES];
  act_t expected_act[$];
  int model_total;

  // Scheduler driver: list of queues it holds, peeks in flight
  typedef struct {
    bit   valid;
    qid_t qid;
    bit   pop;
    bit   frozen;
  } peek_rec_t;

  qid_t active[$];
  peek_rec_t peek_now;
  peek_rec_t peek_resolve;
  bit desc_due;
  desc_t desc_expected;

  // Enqueue driver
  typedef struct {
    longint cycle;
    enq_t   item;
  } enq_rec_t;

  enq_rec_t enq_pending[$];
  int unsigned serial;

  // Flush in progress: packets still ahead of the barrier, and the discards
  // expected at the chain and release ports
  bit flush_pending;
  qid_t flush_qid;
  int flush_ahead;
  longint flush_start;
  chain_t chain_expected[$];
  rel_t rel_expected[$];
  copy_done_t copy_expected[$];
  qid_t drop_expected[$];
  int flush_percent;
  int flush_ready_percent;
  longint flush_count;
  longint discard_count;
  longint flush_cycles_max;
  longint flush_discards_max;
  int flush_discards_now;
  // Egress with a release in every cycle that it is not held
  bit egress_full;
  int rel_wait;
  int rel_wait_max;
  // Knobs of the running phase
  int enq_percent;
  int peek_percent;
  int pop_percent;
  int act_ready_percent;
  int num_queues_used;
  int move_percent;
  bit random_enq;
  bit random_peek;
  longint script_peek_cycle;
  qid_t script_peek_qid;
  bit script_pop;
  bit script_pop_on_enq;

  // Counters
  longint cycle;
  int errors;
  longint enq_count;
  longint pop_count;
  longint act_count;
  longint late_enq_cycle;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic enq_t make_packet(qid_t qid);
    enq_t item;
    item = enq_t'({$urandom, $urandom, $urandom});
    item.op = ENQ_PACKET;
    item.qid = qid;
    // Unique tag in first cell and header offset, so that every copy is told apart
    item.desc.first_cell = cell_t'(serial);
    item.desc.hdr_offset = HDR_OFFSET_W'(serial >> CELL_W);
    item.desc.length = len_t'($urandom_range(1, MTU_BYTES));
    serial++;
    return item;
  endfunction

  function automatic enq_t make_flush(qid_t qid);
    enq_t item;
    item = enq_t'({$urandom, $urandom, $urandom});
    item.op = $urandom_range(0, 1) == 0 ? ENQ_FLUSH : ENQ_DELETE;
    item.qid = qid;
    return item;
  endfunction

  function automatic enq_t make_move(qid_t qid);
    enq_t item;
    item = enq_t'({$urandom, $urandom, $urandom});
    item.op = ENQ_MOVE;
    item.qid = qid;
    return item;
  endfunction

  function automatic void remove_active(qid_t qid);
    for (int index = 0; index < active.size(); index++) begin
      if (active[index] == qid) begin
        active.delete(index);
        return;
      end
    end
  endfunction

  // Model update and checks for the cycle that ends at this edge. An enqueue
  // is applied before a pop of the same cycle.
  // A pop in the cycle of an enqueue to an empty queue takes that packet,
  // and its activation still follows. The queue is then listed empty until
  // a peek finds it so, as after a flush.
  function automatic bit activation_owed(qid_t qid);
    foreach (expected_act[index]) begin
      if (expected_act[index].op == ACT_QUEUE && expected_act[index].qid == qid) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic end_of_cycle();
    qid_t qid;
    peek_rec_t resolved;

    // Enqueue accepted
    if (enq_valid && enq_ready) begin
      qid = enq.qid;
      if (enq.op == ENQ_PACKET) begin
        if (model_queue[qid].size() == 0) begin
          act_t activation;
          if (in_sched[qid] && !flushed[qid]) begin
            fail($sformatf("queue %0d is empty but still scheduled", qid));
          end
          activation = '{op: ACT_QUEUE, qid: qid, port: enq.port, cls: enq.cls};
          expected_act.push_back(activation);
          in_sched[qid] = 1'b1;
        end
        model_queue[qid].push_back(enq.desc);
        model_total++;
      end else if (enq.op == ENQ_FLUSH || enq.op == ENQ_DELETE) begin
        if (flush_pending) fail("second flush while one is in progress");
        flush_pending = 1'b1;
        flush_qid = qid;
        flush_ahead = model_queue[qid].size();
        flush_start = cycle;
        flush_discards_now = 0;
        flush_count++;
      end else begin
        expected_act.push_back('{op: ACT_MOVE, qid: qid, port: enq.port, cls: enq.cls});
      end
      enq_count++;
      late_enq_cycle = cycle;
      void'(enq_pending.pop_front());
    end

    // Descriptor of the pop one cycle back
    if (pop_desc_valid !== desc_due) begin
      fail($sformatf("descriptor valid %b, expected %b", pop_desc_valid, desc_due));
    end else if (desc_due && pop_desc !== desc_expected) begin
      fail($sformatf("descriptor %h, expected %h", pop_desc, desc_expected));
    end
    desc_due = 1'b0;

    // Discard by the flush walk, ordered after the enqueue of this cycle
    if (dut.flush_discard) begin
      qid = dut.peek_qid_r;
      if (!flush_pending || qid != flush_qid || flush_ahead == 0 || model_queue[qid].size() == 0)
      begin
        fail($sformatf("discard of queue %0d with no packet ahead of a flush", qid));
      end else begin
        desc_t gone;
        gone = model_queue[qid].pop_front();
        model_total--;
        flush_ahead--;
        flush_discards_now++;
        discard_count++;
        flushed[qid] = 1'b1;
        // A multicast copy goes to the reference counts instead of the free engine
        if (gone.mcast) begin
          copy_expected.push_back('{
              qid: qid,
              iport: gone.iport,
              prio: gone.prio,
              headroom: gone.headroom,
              cells: cells_of(gone.length),
              first_cell: gone.first_cell
          });
        end else begin
          chain_expected.push_back('{first_cell: gone.first_cell, cells: cells_of(gone.length)});
        end
        drop_expected.push_back(qid);
        rel_expected.push_back('{
            qid: qid,
            iport: gone.iport,
            prio: gone.prio,
            cells: cells_of(gone.length),
            headroom: gone.headroom,
            rel_queue: 1'b1,
            rel_shared: !gone.mcast
        });
      end
    end

    // Entry of the peek one cycle back, and its pop in this cycle. A peek of
    // the frozen queue may read counts that a discard is writing, so only
    // its presence is followed.
    resolved = peek_resolve;
    if (resolved.valid) begin
      qid = resolved.qid;
      if (resolved.frozen) begin
        if (resolved.pop) fail($sformatf("pop of frozen queue %0d", qid));
      end else if (model_queue[qid].size() == 0) begin
        if (peek_present !== 1'b0) fail($sformatf("queue %0d present when empty", qid));
        if (resolved.pop) fail($sformatf("pop of empty queue %0d", qid));
        if (!flushed[qid]) fail($sformatf("peek of empty queue %0d never flushed", qid));
      end else begin
        if (peek_present !== 1'b1) fail($sformatf("queue %0d not present", qid));
        if (peek_len !== model_queue[qid][0].length) begin
          fail($sformatf(
               "queue %0d peek length %0d, expected %0d", qid, peek_len, model_queue[qid][0].length
               ));
        end
        if (peek_more !== (model_queue[qid].size() >= 2)) begin
          fail($sformatf(
               "queue %0d peek more %b with %0d queued", qid, peek_more, model_queue[qid].size()));
        end
        if (resolved.pop) begin
          desc_expected = model_queue[qid].pop_front();
          desc_due = 1'b1;
          model_total--;
          pop_count++;
          if (flush_pending && qid == flush_qid) begin
            if (flush_ahead == 0) fail($sformatf("pop of queue %0d behind its flush", qid));
            else flush_ahead--;
          end
        end
      end

      // The driver follows the device, as the scheduler does
      if (resolved.pop && !peek_more || peek_present === 1'b0) begin
        in_sched[qid] = 1'b0;
        listed[qid] = 1'b0;
        flushed[qid] = activation_owed(qid);
      end else if ($urandom_range(0, 1) == 0) begin
        active.push_front(qid);
      end else begin
        active.push_back(qid);
      end
    end

    // Activation handshake
    if (act_valid && act_ready) begin
      act_count++;
      if (expected_act.size() == 0) begin
        fail($sformatf("unexpected activation of queue %0d", act.qid));
      end else begin
        act_t want;
        want = expected_act.pop_front();
        if (act !== want) begin
          fail($sformatf("activation %p, expected %p", act, want));
        end
      end
      if (act.op == ACT_QUEUE && !listed[act.qid]) begin
        active.push_back(act.qid);
        listed[act.qid] = 1'b1;
      end
    end

    // Discarded packets at the free engine and admission ports
    if (flush_chain_valid && flush_chain_ready) begin
      if (chain_expected.size() == 0) fail($sformatf("unexpected chain %p", flush_chain));
      else begin
        if (flush_chain !== chain_expected[0])
          fail($sformatf("chain %p out of order or wrong, expected %p", flush_chain, chain_expected[0]));
        void'(chain_expected.pop_front());
      end
    end
    if (flush_drop_valid && flush_drop_ready) begin
      if (drop_expected.size() == 0) fail($sformatf("unexpected drop of queue %0d", flush_drop_qid));
      else begin
        if (flush_drop_qid !== drop_expected[0])
          fail($sformatf("drop of queue %0d, expected %0d", flush_drop_qid, drop_expected[0]));
        void'(drop_expected.pop_front());
      end
    end
    if (flush_copy_valid && flush_copy_ready) begin
      if (copy_expected.size() == 0) fail($sformatf("unexpected copy %p", flush_copy));
      else begin
        if (flush_copy !== copy_expected[0])
          fail($sformatf("copy %p out of order or wrong, expected %p", flush_copy, copy_expected[0]));
        void'(copy_expected.pop_front());
      end
    end
    if (flush_rel_valid && !flush_rel_ready) begin
      rel_wait++;
      if (rel_wait > rel_wait_max) rel_wait_max = rel_wait;
    end else begin
      rel_wait = 0;
    end
    if (flush_rel_valid && flush_rel_ready) begin
      if (rel_expected.size() == 0) fail($sformatf("unexpected release %p", flush_rel));
      else begin
        if (flush_rel !== rel_expected[0])
          fail($sformatf("release %p out of order or wrong, expected %p", flush_rel, rel_expected[0]));
        void'(rel_expected.pop_front());
      end
    end

    // End of a flush: every packet ahead was popped or discarded and handed on
    if (flush_done) begin
      if (!flush_pending) begin
        fail("flush done with no flush");
      end else begin
        if (flush_ahead != 0) fail($sformatf("flush done with %0d packets ahead", flush_ahead));
        if (chain_expected.size() != 0 || rel_expected.size() != 0 || copy_expected.size() != 0
            || drop_expected.size() != 0)
          fail("flush done before its discards left");
        if (cycle - flush_start > flush_cycles_max) flush_cycles_max = cycle - flush_start;
        if (flush_discards_now > flush_discards_max) flush_discards_max = flush_discards_now;
        flush_pending = 1'b0;
      end
    end
  endtask

  // Inputs of the next cycle
  task automatic drive_next();
    peek_rec_t next_peek;

    // Frozen queue and held slot of the next cycle, as the scheduler sees them
    frozen_next = dut.upd_flush_r || (dut.o_frozen_valid && !flush_done);
    frozen_qid_next = dut.upd_flush_r ? dut.upd_qid_r : dut.o_frozen_qid;

    // Enqueue stream
    if (random_enq && enq_pending.size() == 0 && $urandom_range(0, 99) < enq_percent) begin
      qid_t qid;
      qid = qid_t'($urandom_range(0, num_queues_used - 1));
      if (!flush_pending && !frozen_next && $urandom_range(0, 999) < flush_percent) begin
        enq_pending.push_back('{cycle: cycle + 1, item: make_flush(qid)});
      end else if ($urandom_range(0, 99) < move_percent) begin
        enq_pending.push_back('{cycle: cycle + 1, item: make_move(qid)});
      end else begin
        enq_pending.push_back('{cycle: cycle + 1, item: make_packet(qid)});
      end
    end
    if (enq_pending.size() != 0 && enq_pending[0].cycle <= cycle + 1) begin
      enq_valid <= 1'b1;
      enq <= enq_pending[0].item;
    end else begin
      enq_valid <= 1'b0;
      enq <= enq_t'({$urandom, $urandom, $urandom});
    end

    // Pop of the peek made in the cycle that just ended, never of the frozen
    // queue, nor of a queue that will be found empty
    peek_resolve = peek_now;
    if (peek_resolve.valid) begin
      peek_resolve.frozen = frozen_next && peek_resolve.qid == frozen_qid_next;
      if (peek_resolve.frozen || !(will_hold(peek_resolve.qid) || script_pop_on_enq
          && enq_offered(peek_resolve.qid))) begin
        peek_resolve.pop = 1'b0;
      end
    end
    pop_valid <= peek_resolve.valid && peek_resolve.pop;
    pop_qid   <= peek_resolve.valid && peek_resolve.pop ? peek_resolve.qid : qid_t'($urandom);

    // Next peek, none in a slot held by the flush
    next_peek = '{valid: 1'b0, qid: '0, pop: 1'b0, frozen: 1'b0};
    if (dut.u_flush.flush_hold_nxt) begin
      next_peek.valid = 1'b0;
    end else if (script_peek_cycle == cycle + 1) begin
      remove_active(script_peek_qid);
      next_peek = '{valid: 1'b1, qid: script_peek_qid, pop: script_pop, frozen: 1'b0};
    end else if (random_peek && active.size() != 0 && $urandom_range(0, 99) < peek_percent) begin
      next_peek.valid = 1'b1;
      next_peek.qid   = active.pop_front();
      next_peek.pop   = $urandom_range(0, 99) < pop_percent;
    end
    peek_now = next_peek;
    peek_valid <= next_peek.valid;
    peek_qid   <= next_peek.valid ? next_peek.qid : qid_t'($urandom);

    act_ready  <= $urandom_range(0, 99) < act_ready_percent;
    flush_chain_ready <= $urandom_range(0, 99) < flush_ready_percent;
    // The slot after a hold of the egress is always free, as at the top level
    if (egress_full) begin
      flush_rel_ready <= flush_egr_hold;
    end else begin
      flush_rel_ready <= flush_egr_hold || $urandom_range(0, 99) < flush_ready_percent;
    end
    flush_copy_ready <= $urandom_range(0, 99) < flush_ready_percent;
    flush_drop_ready <= $urandom_range(0, 99) < flush_ready_percent;
  endtask

  // The queue holds a packet now; one that only an enqueue of the next cycle
  // fills is left for a later visit
  function automatic bit will_hold(qid_t qid);
    return model_queue[qid].size() != 0;
  endfunction

  // A packet for the queue is offered in the pop cycle, which the scheduler
  // sees as present. Only the script pops on it, because in random traffic
  // the enqueue can find ready low.
  function automatic bit enq_offered(qid_t qid);
    return enq_pending.size() != 0 && enq_pending[0].cycle <= cycle + 1
        && enq_pending[0].item.op == ENQ_PACKET && enq_pending[0].item.qid == qid;
  endfunction

  task automatic drive_idle();
    enq_valid  <= 1'b0;
    peek_valid <= 1'b0;
    pop_valid  <= 1'b0;
    act_ready  <= 1'b0;
    flush_chain_ready <= 1'b0;
    flush_rel_ready <= 1'b0;
    flush_copy_ready <= 1'b0;
    flush_drop_ready <= 1'b0;
    peek_now = '{valid: 1'b0, qid: '0, pop: 1'b0, frozen: 1'b0};
  endtask

  // Hazard paths of the device, counted so that a run that misses one fails
  localparam int NUM_COVERS = 8;
  localparam string COVER_NAMES[NUM_COVERS] = '{
      "pop of a packet still in the enqueue pipeline",
      "peek counting an enqueue of the same cycle",
      "back-to-back enqueues to one queue",
      "refill from a link written in the pop cycle",
      "refill from a link written the cycle after the pop",
      "pops of one queue two cycles apart",
      "enqueue and pop of one queue in one cycle",
      "activation into the last FIFO entry"
  };
  longint cover_count[NUM_COVERS];
  bit frozen_next;
  qid_t frozen_qid_next;
  qid_t pop_qid_prev[2];
  bit pop_prev[2];

  always @(posedge clk) begin
    if (rst_n) begin
      if (pop_valid && dut.peek_stored == '0) cover_count[0]++;
      if (u_pops_check.last_peek_r && dut.hit_now) cover_count[1]++;
      if (dut.upd_valid_r && dut.last_valid_r && dut.last_qid_r == dut.upd_qid_r) cover_count[2]++;
      if (dut.out_valid_r && dut.out_refill_r &&
          dut.link_we_r && dut.link_waddr_r == dut.out_desc_r)
        cover_count[3]++;
      if (dut.out_valid_r && dut.out_refill_r && dut.upd_link_we &&
          dut.upd_link_addr == dut.out_desc_r)
        cover_count[4]++;
      if (pop_valid && pop_prev[1] && pop_qid_prev[1] == pop_qid) cover_count[5]++;
      if (pop_valid && enq_valid && enq_ready && enq.qid == pop_qid) cover_count[6]++;
      if (dut.act_push && dut.act_count == 3) cover_count[7]++;
    end
    pop_prev[1] <= pop_prev[0];
    pop_qid_prev[1] <= pop_qid_prev[0];
    pop_prev[0] <= rst_n && pop_valid;
    pop_qid_prev[0] <= pop_qid;
  end

  // Reset is requested between edges and applied from the next edge on
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      end_of_cycle();
    end
    if (reset_request) begin
      rst_n <= 1'b0;
      drive_idle();
    end else begin
      rst_n <= 1'b1;
      drive_next();
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit idle();
    return model_total == 0 && expected_act.size() == 0 && enq_pending.size() == 0 &&
        !peek_now.valid && !peek_resolve.valid && !desc_due && !enq_valid && !flush_pending &&
        active.size() == 0;
  endfunction

  // Stop new traffic and let the scheduler empty every queue
  task automatic drain(string phase);
    longint start;
    random_enq = 1'b0;
    random_peek = 1'b1;
    peek_percent = 100;
    pop_percent = 100;
    act_ready_percent = 100;
    flush_ready_percent = 100;
    start = cycle;
    while (!idle() && cycle - start < DRAIN_CYCLES) begin
      @(posedge clk);
    end
    wait_cycles(4);
    if (!idle()) begin
      fail($sformatf(
           "%s: %0d packets and %0d activations left after drain",
           phase,
           model_total,
           expected_act.size()
           ));
      for (int queue = 0, shown = 0; queue < NUM_QUEUES && shown < 4; queue++) begin
        if (model_queue[queue].size() != 0) begin
          $display("  queue %0d holds %0d, scheduled %b", queue, model_queue[queue].size(),
                   in_sched[queue]);
          shown++;
        end
      end
    end
    if (active.size() != 0) begin
      fail($sformatf("%s: %0d queues still listed when empty", phase, active.size()));
      active.delete();
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (in_sched[queue]) begin
        fail($sformatf("%s: queue %0d still scheduled when empty", phase, queue));
        in_sched[queue] = 1'b0;
      end
    end
    $display("%s: done at cycle %0d, %0d enqueues, %0d pops so far", phase, cycle, enq_count,
             pop_count);
  endtask

  task automatic random_phase(string phase, int queues, int cycles, int enq_pct, int peek_pct,
                              int pop_pct, int act_pct, int move_pct);
    num_queues_used = queues;
    enq_percent = enq_pct;
    peek_percent = peek_pct;
    pop_percent = pop_pct;
    act_ready_percent = act_pct;
    move_percent = move_pct;
    random_enq = 1'b1;
    random_peek = 1'b1;
    wait_cycles(cycles);
    drain(phase);
  endtask

  // A queue holds one packet and gets a second enqueue at a chosen offset
  // from its last peek (cycle t) and pop (t+1); both packets must leave.
  task automatic directed_last_pop(qid_t qid, int offset, bit pop);
    longint peek_cycle;
    random_enq = 1'b0;
    random_peek = 1'b0;
    act_ready_percent = 100;
    enq_pending.push_back('{cycle: cycle + 1, item: make_packet(qid)});
    while (!(active.size() == 1 && active[0] == qid)) begin
      @(posedge clk);
    end
    peek_cycle = cycle + 4;
    script_peek_qid = qid;
    script_pop = pop;
    script_peek_cycle = peek_cycle;
    enq_pending.push_back('{cycle: peek_cycle + offset, item: make_packet(qid)});
    while (cycle <= peek_cycle + 3) begin
      @(posedge clk);
    end
    if (late_enq_cycle != peek_cycle + offset) begin
      fail($sformatf(
           "directed enqueue landed at offset %0d, wanted %0d", late_enq_cycle - peek_cycle, offset
           ));
    end
    script_peek_cycle = -1;
    drain($sformatf("last pop, queue %0d, offset %0d, pop %0d", qid, offset, pop));
  endtask

  // A flush empties a queue that stays listed, and the next peek of it meets
  // an enqueue in its pop cycle. The scheduler pops on the presence that this
  // enqueue gives, so the pop must take the new packet.
  task automatic flush_then_pop(qid_t qid);
    longint peek_cycle;
    longint pops;
    random_enq = 1'b0;
    random_peek = 1'b0;
    act_ready_percent = 100;
    flush_ready_percent = 100;
    enq_pending.push_back('{cycle: cycle + 1, item: make_packet(qid)});
    while (!(active.size() == 1 && active[0] == qid)) begin
      @(posedge clk);
    end
    enq_pending.push_back('{cycle: cycle + 1, item: make_flush(qid)});
    while (enq_pending.size() != 0 || flush_pending) begin
      @(posedge clk);
    end
    if (model_queue[qid].size() != 0 || !listed[qid]) begin
      fail($sformatf("queue %0d is not left empty and listed by its flush", qid));
    end

    pops = pop_count;
    peek_cycle = cycle + 4;
    script_peek_qid = qid;
    script_pop = 1'b1;
    script_pop_on_enq = 1'b1;
    script_peek_cycle = peek_cycle;
    enq_pending.push_back('{cycle: peek_cycle + 1, item: make_packet(qid)});
    while (cycle <= peek_cycle + 3) begin
      @(posedge clk);
    end
    if (late_enq_cycle != peek_cycle + 1) begin
      fail($sformatf("enqueue after the flush landed at offset %0d", late_enq_cycle - peek_cycle));
    end
    if (pop_count != pops + 1) fail("no pop of the packet enqueued in the pop cycle");
    script_peek_cycle = -1;
    script_pop_on_enq = 1'b0;
    drain($sformatf("pop after a flush, queue %0d", qid));
  endtask

  // Reset in mid-traffic: everything queued is discarded, and an enqueue
  // offered from the first cycle after reset waits for initialization
  task automatic reset_in_traffic(int cycles);
    num_queues_used = 64;
    enq_percent = 90;
    peek_percent = 80;
    pop_percent = 80;
    act_ready_percent = 60;
    move_percent = 2;
    random_enq = 1'b1;
    random_peek = 1'b1;
    wait_cycles(cycles);
    @(negedge clk);
    reset_request = 1'b1;
    random_enq = 1'b0;
    random_peek = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    $display("reset at cycle %0d with %0d packets queued", cycle, model_total);
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      model_queue[queue].delete();
      in_sched[queue] = 1'b0;
      listed[queue] = 1'b0;
      flushed[queue] = 1'b0;
    end
    flush_pending = 1'b0;
    chain_expected.delete();
    rel_expected.delete();
    copy_expected.delete();
    drop_expected.delete();
    expected_act.delete();
    active.delete();
    enq_pending.delete();
    peek_resolve = '{valid: 1'b0, qid: '0, pop: 1'b0, frozen: 1'b0};
    desc_due = 1'b0;
    model_total = 0;
    enq_pending.push_back('{cycle: cycle + 1, item: make_packet(qid_t'(7))});
    reset_request = 1'b0;
    @(posedge clk);
    while (!init_done) begin
      @(posedge clk);
    end
    $display("initialized again after %0d cycles", cycle);
    random_phase("after reset", 64, 20_000, 80, 80, 80, 70, 1);
  endtask

  // A queue of 4,000 packets flushed while the scheduler pops other queues
  // in every free slot
  task automatic flush_long();
    longint start;
    random_enq = 1'b0;
    random_peek = 1'b0;
    act_ready_percent = 100;
    flush_ready_percent = 100;
    for (int i = 0; i < 4000; i++) begin
      enq_pending.push_back('{cycle: cycle + 1, item: make_packet(qid_t'(i < 3000 ? 9 : 10 + i % 8))});
    end
    while (enq_pending.size() != 0) @(posedge clk);
    num_queues_used = 1;
    peek_percent = 100;
    pop_percent = 100;
    random_peek = 1'b1;
    enq_pending.push_back('{cycle: cycle + 1, item: make_flush(qid_t'(9))});
    start = cycle;
    while (enq_pending.size() != 0 || flush_pending) @(posedge clk);
    $display("MEASURED flush of %0d packets ahead in %0d cycles, with pops of other queues",
             flush_discards_now, cycle - start);
    if (flush_discards_now < 2000) fail("the long flush discarded too few packets");
    drain("long flush");
  endtask

  // The same flush while the egress sends a last beat in every cycle that it
  // is not held, so a release goes only in the slot that the flush takes
  task automatic flush_egress_full();
    longint start;
    int discards;
    random_enq = 1'b0;
    random_peek = 1'b0;
    act_ready_percent = 100;
    flush_ready_percent = 100;
    for (int i = 0; i < 3000; i++) begin
      enq_pending.push_back('{cycle: cycle + 1, item: make_packet(qid_t'(11))});
    end
    while (enq_pending.size() != 0) @(posedge clk);
    egress_full = 1'b1;
    rel_wait_max = 0;
    enq_pending.push_back('{cycle: cycle + 1, item: make_flush(qid_t'(11))});
    start = cycle;
    while (enq_pending.size() != 0 || flush_pending) @(posedge clk);
    discards = flush_discards_now;
    egress_full = 1'b0;
    $display("MEASURED flush of %0d packets under full egress in %0d cycles, longest release wait %0d cycles",
             discards, cycle - start, rel_wait_max);
    if (discards != 3000) fail($sformatf("the flush discarded %0d of 3000 packets", discards));
    if (rel_wait_max > 11) fail($sformatf("a release waited %0d cycles under full egress", rel_wait_max));
    if (cycle - start > 12 * discards + 200)
      fail($sformatf("the flush under full egress took %0d cycles", cycle - start));
    drain("flush under full egress");
  endtask

  // Back-to-back traffic: an enqueue and a pop offered in every cycle
  task automatic rate_phase();
    longint start_enq;
    longint start_pop;
    longint start_cycle;
    real enq_rate;
    real pop_rate;

    num_queues_used = RATE_QUEUES;
    move_percent = 0;
    act_ready_percent = 100;
    enq_percent = 100;
    random_enq = 1'b1;
    random_peek = 1'b0;
    wait_cycles(RATE_WARMUP);
    peek_percent = 100;
    pop_percent  = 100;
    random_peek  = 1'b1;
    wait_cycles(RATE_WARMUP);

    start_enq   = enq_count;
    start_pop   = pop_count;
    start_cycle = cycle;
    wait_cycles(RATE_WINDOW);
    enq_rate = real'(enq_count - start_enq) / real'(cycle - start_cycle);
    pop_rate = real'(pop_count - start_pop) / real'(cycle - start_cycle);
    $display("MEASURED enqueue rate %0.4f per cycle over %0d cycles, %0d queues", enq_rate,
             cycle - start_cycle, RATE_QUEUES);
    $display("MEASURED dequeue rate %0.4f per cycle over %0d cycles, %0d queues", pop_rate,
             cycle - start_cycle, RATE_QUEUES);
    if (enq_count - start_enq != cycle - start_cycle) begin
      fail("enqueues did not sustain one per cycle");
    end
    if (pop_count - start_pop != cycle - start_cycle) begin
      fail("pops did not sustain one per cycle");
    end
    drain("back-to-back");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed);
    $display("seed %0d", seed);

    cycle = 0;
    errors = 0;
    serial = 0;
    script_peek_cycle = -1;
    script_pop_on_enq = 1'b0;
    flush_percent = 0;
    flush_ready_percent = 100;
    egress_full = 1'b0;
    rel_wait = 0;
    rel_wait_max = 0;
    flush_pending = 1'b0;
    random_enq = 1'b0;
    random_peek = 1'b0;
    peek_now = '{valid: 1'b0, qid: '0, pop: 1'b0, frozen: 1'b0};
    peek_resolve = peek_now;
    desc_due = 1'b0;
    model_total = 0;
    enq_valid = 1'b0;
    peek_valid = 1'b0;
    pop_valid = 1'b0;
    act_ready = 1'b0;
    enq = '0;
    peek_qid = '0;
    pop_qid = '0;

    wait_cycles(5);
    @(negedge clk);
    reset_request = 1'b0;
    @(posedge clk);
    while (!init_done) begin
      @(posedge clk);
    end
    $display("initialized after %0d cycles", cycle);

    // Enqueue around the last pop of a one-packet queue
    for (int pop = 1; pop >= 0; pop--) begin
      for (int offset = -1; offset <= 2; offset++) begin
        directed_last_pop(qid_t'(100 + offset), offset, pop[0]);
      end
    end
    flush_then_pop(qid_t'(120));

    // Few queues: same-queue hazards in every relative cycle
    random_phase("one queue", 1, 20_000, 50, 90, 80, 70, 0);
    random_phase("four queues", 4, 30_000, 60, 80, 75, 60, 2);
    random_phase("four queues, fast", 4, 30_000, 95, 95, 95, 90, 1);
    random_phase("sixteen queues, slow scheduler", 16, 30_000, 70, 30, 60, 40, 2);

    // Many queues
    random_phase("all queues", NUM_QUEUES, 60_000, 80, 70, 70, 50, 1);
    random_phase("all queues, pool full", NUM_QUEUES, 60_000, 100, 30, 90, 80, 0);

    // Flushes and deletes among enqueues and pops of their own queue
    flush_ready_percent = 70;
    flush_percent = 30;
    random_phase("flush, one queue", 1, 20_000, 70, 60, 70, 70, 0);
    random_phase("flush, four queues", 4, 30_000, 90, 90, 90, 80, 1);
    flush_ready_percent = 20;
    flush_percent = 10;
    random_phase("flush, sixteen queues, slow ports", 16, 40_000, 80, 50, 60, 60, 1);
    flush_ready_percent = 90;
    flush_percent = 2;
    random_phase("flush, all queues", NUM_QUEUES, 60_000, 100, 90, 90, 80, 0);
    flush_long();
    flush_egress_full();
    flush_percent = 0;

    reset_in_traffic(5_000);

    rate_phase();

    $display("MEASURED %0d enqueues, %0d pops, %0d activations", enq_count, pop_count, act_count);
    $display("MEASURED %0d flushes, %0d packets discarded, longest flush %0d cycles for %0d discards",
             flush_count, discard_count, flush_cycles_max, flush_discards_max);
    if (flush_count == 0 || discard_count == 0) fail("no flush discarded a packet");
    for (int index = 0; index < NUM_COVERS; index++) begin
      $display("cover %-52s %0d", COVER_NAMES[index], cover_count[index]);
      if (cover_count[index] == 0) begin
        fail($sformatf("not covered: %s", COVER_NAMES[index]));
      end
    end
    if (enq_count - act_count + pop_count == 0) begin
      fail("no traffic");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
