// Unit testbench of the timing wheel, against a list of held (node, time)
module tb_wheel
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    parameter int TIME_W = 32
);

  // A node is offered at the earliest three cycles after its time, or four
  // after the insert that is accepted already due.
  localparam int LATENCY = 3;
  localparam longint HORIZON = 64'd1 << (TIME_W - 2);
  localparam longint WRAP = 64'd1 << TIME_W;
  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int NUM_INDICES = NUM_QUEUES * 2 ** WHEEL_TAG_W;
  // A node of a full load is offered at most this many cycles after its
  // first allowed cycle, found by the full-load phase below
  localparam int FULL_LOAD_LATE = 8;

  logic                   clk;
  logic                   rst_n;
  logic [     TIME_W-1:0] wheel_time;
  logic                   insert_valid;
  qid_t                   insert_qid;
  logic [WHEEL_TAG_W-1:0] insert_tag;
  logic [     TIME_W-1:0] insert_time;
  logic                   insert_ready;
  logic                   expire_valid;
  qid_t                   expire_qid;
  logic [WHEEL_TAG_W-1:0] expire_tag;
  int                     expire_index;
  logic                   expire_ready;
  qid_t                   check_qid;
  logic [WHEEL_TAG_W-1:0] check_tag;
  logic                   check_stale;
  logic                   init_done;

  gtm_shaper_wheel #(
      .NUM_QUEUES(NUM_QUEUES),
      .TIME_W    (TIME_W)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_time        (wheel_time),
      .i_insert_valid(insert_valid),
      .i_insert_qid  (insert_qid),
      .i_insert_tag  (insert_tag),
      .i_insert_time (insert_time),
      .o_insert_ready(insert_ready),
      .o_expire_valid(expire_valid),
      .o_expire_qid  (expire_qid),
      .o_expire_tag  (expire_tag),
      .i_expire_ready(expire_ready),
      .o_check_qid   (check_qid),
      .o_check_tag   (check_tag),
      .i_check_stale (check_stale),
      .o_init_done   (init_done)
  );

  assign expire_index = int'(expire_tag) * NUM_QUEUES + int'(expire_qid);

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Reference: every held node, named by tag and queue, with its time and the
  // first cycle it may be offered, all counted from the first cycle after reset
  bit     held          [NUM_INDICES];
  bit     stale         [NUM_INDICES];
  longint stale_at      [NUM_INDICES];
  longint when_abs      [NUM_INDICES];
  longint offer_at      [NUM_INDICES];
  int     due_by_cycle  [longint];
  int     free_nodes    [          $];
  longint cycle;
  longint start_time;
  int     held_count;
  int     overdue;
  int     errors;
  int     expiries;
  int     inserts;
  int     worst_late;
  int     lone_checked;
  int     recycled      [          $];
  bit     recycle;
  int     insert_stalls;

  // Events of each cycle. The migrated node and the level-zero writes are
  // read inside the wheel, because no port shows them.
  longint triple_cycles;
  longint paired_cycles;
  longint migrations;

  // Stale nodes, each offered within one level-one span and two windows of
  // being marked, and never later than its own time
  localparam longint STALE_BOUND = 64'd65536 + 64'd512 + LATENCY;
  int     stale_offered;
  int     stale_early;
  longint stale_worst;

  always_comb check_stale = stale[int'(check_tag)*NUM_QUEUES+int'(check_qid)];

  // Options of the running phase
  bit     check_busy;
  int     slack;
  int     ready_percent;

  function automatic logic [TIME_W-1:0] wheel_of(longint abs_cycle);
    return TIME_W'((start_time + abs_cycle) % WRAP);
  endfunction

  // Checks and bookkeeping on each edge, on the values driven before it
  always @(posedge clk) begin
    if (rst_n) begin
      if (due_by_cycle.exists(cycle)) begin
        overdue += due_by_cycle[cycle];
        due_by_cycle.delete(cycle);
      end

      if (expire_valid) begin
        if (int'(expire_qid) >= NUM_QUEUES || !held[expire_index]) begin
          $display("ERROR cycle %0d: queue %0d tag %0d offered but not held", cycle, expire_qid,
                   expire_tag);
          errors++;
        end else if (cycle < offer_at[expire_index] && !stale[expire_index]) begin
          $display("ERROR cycle %0d: queue %0d tag %0d offered early, time %0d, first allowed %0d",
                   cycle, expire_qid, expire_tag, when_abs[expire_index], offer_at[expire_index]);
          errors++;
        end else if (stale[expire_index] && cycle > stale_at[expire_index] + STALE_BOUND
                     && cycle > offer_at[expire_index] + slack) begin
          $display("ERROR cycle %0d: stale queue %0d tag %0d offered %0d cycles after it was marked, time %0d",
                   cycle, expire_qid, expire_tag, cycle - stale_at[expire_index], when_abs[expire_index]);
          errors++;
        end else if (expire_ready) begin
          if (stale[expire_index]) begin
            stale[expire_index] = 1'b0;
            stale_offered++;
            if (cycle < offer_at[expire_index]) stale_early++;
            if (cycle < offer_at[expire_index] && cycle - stale_at[expire_index] > stale_worst) begin
              stale_worst = cycle - stale_at[expire_index];
            end
          end
          if (cycle - offer_at[expire_index] > worst_late) begin
            worst_late = int'(cycle - offer_at[expire_index]);
          end
          if (offer_at[expire_index] + slack <= cycle) begin
            overdue--;
          end else begin
            due_by_cycle[offer_at[expire_index]+slack]--;
          end
          held[expire_index] = 1'b0;
          held_count--;
          expiries++;
          if (recycle) begin
            recycled.push_back(expire_index);
          end else begin
            free_nodes.push_back(expire_index);
          end
        end
      end else if (check_busy && overdue > 0) begin
        $display("ERROR cycle %0d: %0d nodes overdue and nothing offered", cycle, overdue);
        errors++;
      end

      if (insert_valid && insert_ready && dut.take_migrate && expire_valid && expire_ready) begin
        triple_cycles++;
      end
      if (dut.write0_insert && dut.write0_migrate) begin
        paired_cycles++;
      end
      if (dut.take_migrate) begin
        migrations++;
      end

      if (insert_valid && insert_ready) begin
        longint when;
        int     index;
        index = int'(insert_tag) * NUM_QUEUES + int'(insert_qid);
        when = cycle + longint'($signed(insert_time - wheel_time));
        held[index] = 1'b1;
        when_abs[index] = when;
        offer_at[index] = (when > cycle + 1 ? when : cycle + 1) + LATENCY;
        if (offer_at[index] + slack <= cycle + 1) begin
          overdue++;
        end else if (due_by_cycle.exists(offer_at[index] + slack)) begin
          due_by_cycle[offer_at[index]+slack]++;
        end else begin
          due_by_cycle[offer_at[index]+slack] = 1;
        end
        held_count++;
        inserts++;
      end
      cycle++;
    end
  end

  // Stop at the first error, so a faulty wheel fails in a short run
  always @(negedge clk) begin
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors at cycle %0d", errors, cycle);
      $finish;
    end
  end

  // Time and the ready of the expiry port
  always @(posedge clk) begin
    if (!rst_n) begin
      wheel_time <= wheel_of(0);
    end else begin
      wheel_time <= wheel_time + 1'b1;
    end
  end

  always @(negedge clk) begin
    expire_ready = $urandom_range(99) < ready_percent;
  end

  // Inputs change on the falling edge, by blocking assignments. The insert
  // ready depends on registers only, so its value there is the one the next
  // rising edge takes.
  task automatic offer_queue(int index, longint when);
    if (when >= cycle + HORIZON) when = cycle + HORIZON - 1;
    insert_valid = 1'b1;
    insert_qid   = qid_t'(index % NUM_QUEUES);
    insert_tag   = WHEEL_TAG_W'(index / NUM_QUEUES);
    insert_time  = wheel_of(when);
    while (!insert_ready) begin
      insert_stalls++;
      @(negedge clk);
    end
    @(negedge clk);
    insert_valid = 1'b0;
  endtask

  task automatic offer(longint when);
    offer_queue(free_nodes.pop_front(), when);
  endtask

  // Lone insert, its delay counted from the edge that may take it
  task automatic insert(longint delay);
    offer(cycle + delay);
  endtask

  // Back-to-back inserts: one per cycle while the port is ready
  task automatic insert_burst(int count, longint delay_min, longint delay_max);
    for (int index = 0; index < count && free_nodes.size() > 0; index++) begin
      offer(cycle + delay_min + longint'($urandom_range(32'(delay_max - delay_min))));
    end
  endtask

  task automatic wait_empty(longint limit);
    longint deadline;
    deadline = cycle + limit;
    while (held_count > 0 && cycle < deadline) @(negedge clk);
    if (held_count > 0) begin
      $display("ERROR cycle %0d: %0d nodes still held", cycle, held_count);
      errors++;
    end
    repeat (8) @(negedge clk);
  endtask

  function automatic longint far_delay();
    longint limit;
    limit = HORIZON - 1 < 64'd300000 ? HORIZON - 1 : 64'd300000;
    return 64'd66000 + longint'($urandom_range(32'(limit - 64'd66000)));
  endfunction

  // A delay drawn from the mix of the random phase
  function automatic longint random_delay();
    int pick;
    pick = $urandom_range(99);
    if (pick < 8) return -longint'($urandom_range(40));
    if (pick < 50) return longint'($urandom_range(700));
    if (pick < 60) return 64'd256 * longint'($urandom_range(40)) + longint'($urandom_range(2)) - 1;
    if (pick < 94) return longint'($urandom_range(20000));
    if (TIME_W > 16) return far_delay();
    return longint'($urandom_range(32'(HORIZON - 1)));
  endfunction

  // Recycled load: nodes are offered first, then every expired node is
  // offered again at once for the given cycles, short_percent of them due
  // within 200 cycles and the rest delay cycles ahead
  longint loop_expiries;

  function automatic longint loop_delay(longint delay, int short_percent);
    if ($urandom_range(99) < short_percent) return longint'($urandom_range(200, 2));
    return delay;
  endfunction

  task automatic loop_load(int nodes, longint delay, int short_percent, longint cycles);
    longint start_cycle;
    longint start_expiries;
    longint start_inserts;
    longint start_migrations;
    recycle = 1'b1;
    for (int index = 0; index < nodes; index++) begin
      offer(cycle + loop_delay(delay, short_percent));
    end
    start_cycle = cycle;
    start_expiries = expiries;
    start_inserts = inserts;
    start_migrations = migrations;
    insert_stalls = 0;
    worst_late = 0;
    triple_cycles = 0;
    paired_cycles = 0;
    while (cycle < start_cycle + cycles) begin
      if (recycled.size() > 0) begin
        offer_queue(recycled.pop_front(), cycle + loop_delay(delay, short_percent));
      end else begin
        @(negedge clk);
      end
    end
    loop_expiries = expiries - start_expiries;
    $display(
        "MEASURED wheel load of %0d nodes, %0d %% near: per cycle %.3f inserts, %.3f migrations and %.3f expiries",
        nodes, short_percent, real'(inserts - start_inserts) / real'(cycles),
        real'(migrations - start_migrations) / real'(cycles), real'(loop_expiries) / real'(cycles));
    $display(
        "MEASURED wheel load of %0d nodes: %0d cycles of %0d with all three, %0d with both level-zero writes, %0d insert stalls, a node up to %0d cycles late",
        nodes, triple_cycles, cycles, paired_cycles, insert_stalls, worst_late);
    recycle = 1'b0;
    while (recycled.size() > 0) free_nodes.push_back(recycled.pop_front());
    wait_empty(4000 + delay);
    while (recycled.size() > 0) free_nodes.push_back(recycled.pop_front());
  endtask

  initial begin
    int seed;
    int lone_delays[$];
    int full_slot[] = '{200, 254, 255, 256};

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    held_count = 0;
    migrations = 0;
    overdue = 0;
    worst_late = 0;
    lone_checked = 0;
    check_busy = 1'b1;
    recycle = 1'b0;
    insert_stalls = 0;
    slack = 0;
    ready_percent = 100;
    // The counter starts near its wrap, so every width wraps in the run
    start_time = WRAP - 64'd5000 - longint'($urandom_range(1000));
    stale_offered = 0;
    stale_early = 0;
    stale_worst = 0;
    for (int index = 0; index < NUM_INDICES; index++) begin
      held[index] = 1'b0;
      stale[index] = 1'b0;
      free_nodes.push_back(index);
    end
    free_nodes.shuffle();
    insert_valid = 1'b0;
    insert_qid = '0;
    insert_tag = '0;
    insert_time = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    if (init_done !== 1'b0) begin
      $display("ERROR init_done not clear in reset");
      errors++;
    end
    rst_n = 1'b1;
    @(negedge clk);
    if (init_done !== 1'b1) begin
      $display("ERROR init_done not set after reset");
      errors++;
    end

    // Lone nodes, each offered exactly LATENCY cycles after its time
    lone_delays = '{
        -9,
        -1,
        0,
        1,
        2,
        3,
        4,
        254,
        255,
        256,
        257,
        511,
        512,
        513,
        767,
        768,
        1000,
        65535
    };
    for (int index = 0; index < 140; index++) begin
      lone_delays.push_back(index < 120 ? int'($urandom_range(3000)) : int'($urandom_range(70000)));
    end
    if (TIME_W > 16) begin
      lone_delays.push_back(65536);
      lone_delays.push_back(65537 + 256);
      lone_delays.push_back(int'(far_delay()));
    end
    foreach (lone_delays[index]) begin
      longint delay;
      delay = longint'(lone_delays[index]);
      if (delay >= HORIZON) delay = HORIZON - 1;
      // Insert at every phase of a window
      repeat ($urandom_range(300)) @(negedge clk);
      insert(delay);
      wait_empty(delay + 100);
      lone_checked++;
    end
    if (worst_late != 0) begin
      $display("ERROR lone nodes were offered up to %0d cycles late", worst_late);
      errors++;
    end
    $display("MEASURED wheel lone nodes: %0d, each offered %0d cycles after its time",
             lone_checked, LATENCY);

    // Many nodes of one cycle, in level zero and through a level-one slot
    slack = 1;
    worst_late = 0;
    for (int round = 0; round < 2; round++) begin
      longint target;
      target = cycle + (round == 0 ? 600 : 3000);
      for (int index = 0; index < 200; index++) begin
        offer(target);
      end
      wait_empty(4000);
    end
    $display("MEASURED wheel 200 nodes of one cycle: the last offered %0d cycles after its time",
             worst_late + LATENCY);

    // Bursts of inserts, one per cycle
    for (int round = 0; round < 6; round++) begin
      insert_burst(600, 0, round < 3 ? 3000 : 30000);
      repeat ($urandom_range(2000)) @(negedge clk);
    end
    wait_empty(40000);

    // Steady load through level one: 2,800 nodes (900 in the reduced
    // build), each inserted again 3,000 cycles (960) ahead when it expires,
    // so an insert and an expiry come in most cycles and every node migrates
    loop_load(NUM_INDICES < 4096 ? 900 : 2800, NUM_INDICES < 4096 ? 960 : 3000, 0, 30000);
    if (loop_expiries < 27000 || insert_stalls != 0) begin
      $display("ERROR steady load: %0d expiries and %0d insert stalls in 30000 cycles",
               loop_expiries, insert_stalls);
      errors++;
    end

    // Full load: more nodes than fit in the loop, so the expiry port is busy
    // in every cycle and every expired node is inserted again at once
    slack = FULL_LOAD_LATE;
    worst_late = 0;
    loop_load(NUM_INDICES < 4096 ? 984 : 3024, NUM_INDICES < 4096 ? 960 : 3000, 0, 30000);
    if (triple_cycles < 29700 || insert_stalls != 0 || worst_late > FULL_LOAD_LATE) begin
      $display("ERROR full load: %0d of 30000 cycles with an insert, a migration and an expiry",
               triple_cycles);
      $display("ERROR full load: %0d insert stalls, a node up to %0d cycles late", insert_stalls,
               worst_late);
      errors++;
    end

    // Half the inserts due within 200 cycles, so they go to level zero while
    // the migration of the other half places its nodes there too. Nodes due
    // close together queue for the expiry port, so lateness is bounded here
    // by the idle check of the port alone.
    loop_load(NUM_INDICES < 4096 ? 520 : 1500, NUM_INDICES < 4096 ? 960 : 3000, 50, 30000);
    if (paired_cycles < 3000 || insert_stalls != 0 || loop_expiries < 27000) begin
      $display("ERROR mixed load: %0d cycles with both level-zero writes, %0d expiries",
               paired_cycles, loop_expiries);
      $display("ERROR mixed load: %0d insert stalls", insert_stalls);
      errors++;
    end
    slack = 1;
    worst_late = 0;

    // Both tags of one queue: the older entry far out, the newer one near,
    // and each comes back with its own tag at its own time
    for (int round = 0; round < 40; round++) begin
      int qid;
      int hold;
      qid = -1;
      foreach (free_nodes[index]) begin
        if (free_nodes[index] < NUM_QUEUES) begin
          qid = free_nodes[index];
          free_nodes.delete(index);
          break;
        end
      end
      foreach (free_nodes[index]) begin
        if (free_nodes[index] == qid + NUM_QUEUES) begin
          free_nodes.delete(index);
          break;
        end
      end
      hold = round < 20 ? 2000 + int'($urandom_range(3000)) : int'($urandom_range(600));
      offer_queue(qid, cycle + hold);
      repeat ($urandom_range(hold / 2)) @(negedge clk);
      offer_queue(qid + NUM_QUEUES, cycle + int'($urandom_range(300)));
      wait_empty(hold + 1000);
    end

    // Stale nodes: nodes filed up to a level-one span ahead, or beyond the
    // horizon, and half of them marked stale at random points of their wait.
    // A stale node in level one is placed due at its migration, so it comes
    // out early, and no later than one span after it was marked.
    begin
      int   marked[$];
      int   nodes[$];
      for (int index = 0; index < 300; index++) begin
        int node;
        node = free_nodes.pop_front();
        nodes.push_back(node);
        if (index < 30 && TIME_W > 16) begin
          offer_queue(node, cycle + far_delay());
        end else begin
          offer_queue(node, cycle + 600 + longint'($urandom_range(
                      32'((HORIZON - 1 < 64'd60000 ? HORIZON - 1 : 64'd60000) - 64'd600))));
        end
      end
      nodes.shuffle();
      for (int index = 0; index < 150; index++) begin
        marked.push_back(nodes[index]);
      end
      foreach (marked[index]) begin
        repeat ($urandom_range(10)) @(negedge clk);
        if (held[marked[index]]) begin
          stale[marked[index]] = 1'b1;
          stale_at[marked[index]] = cycle;
        end
      end
      wait_empty(HORIZON + 66000);
    end
    $display("MEASURED wheel stale nodes: %0d offered, %0d of them early, the latest early one %0d cycles after it was marked (bound %0d)",
             stale_offered, stale_early, stale_worst, STALE_BOUND);
    if (stale_early < 100) begin
      $display("ERROR only %0d of %0d stale nodes were offered early", stale_early, stale_offered);
      errors++;
    end

    // Random inserts with a random ready
    for (int round = 0; round < 4; round++) begin
      ready_percent = round == 0 ? 100 : 40 + 20 * round;
      for (int step = 0; step < 40000; step++) begin
        if ($urandom_range(99) < 30 && free_nodes.size() > 0) begin
          offer(cycle + random_delay());
        end else begin
          @(negedge clk);
        end
      end
    end
    ready_percent = 100;
    wait_empty(HORIZON + 1000);

    // Nodes beyond the horizon of level one, parked and placed again
    for (int index = 0; index < 100; index++) begin
      insert(TIME_W > 16 ? far_delay() : longint'($urandom_range(32'(HORIZON - 1))));
    end
    wait_empty(HORIZON + 1000);

    // Expiry held off while nodes fall due, then released
    insert_burst(500, 0, 1500);
    ready_percent = 0;
    repeat (3000) @(negedge clk);
    ready_percent = 100;
    wait_empty(4000);
    insert_burst(500, 0, 1500);
    ready_percent = 15;
    wait_empty(40000);
    ready_percent = 100;

    // One node in each cycle of a window, the earliest inserted first, so it
    // is migrated last. A slot of up to 254 nodes migrates in time, and one
    // of more makes its last node that many cycles late.
    slack = 0;
    foreach (full_slot[round]) begin
      longint window_start;
      window_start = ((start_time + cycle) / 256 + 20) * 256 - start_time;
      worst_late   = 0;
      check_busy   = 1'b0;
      for (int index = 0; index < full_slot[round]; index++) begin
        offer(window_start + longint'(index));
      end
      wait_empty(8000);
      $display("MEASURED wheel slot of %0d nodes: the last offered %0d cycles late",
               full_slot[round], worst_late);
      if (worst_late != (full_slot[round] > 254 ? full_slot[round] - 254 : 0)) begin
        $display("ERROR slot of %0d nodes: a node %0d cycles late", full_slot[round], worst_late);
        errors++;
      end
    end

    // A level-one slot far too full to migrate in one window: late, never early
    begin
      longint window_start;
      window_start = ((start_time + cycle) / 256 + 20) * 256 - start_time;
      for (int index = 0; index < (NUM_INDICES < 4096 ? 900 : 1500); index++) begin
        offer(window_start + longint'($urandom_range(255)));
      end
    end
    wait_empty(20000);

    $display("MEASURED wheel expiries: %0d of %0d inserts, %0d cycles", expiries, inserts, cycle);
    if (errors == 0 && expiries == inserts && expiries > 20000 && lone_checked > 150) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors, %0d expiries of %0d inserts", errors, expiries, inserts);
    end
    $finish;
  end

  initial begin
    longint watchdog_cycles;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = WATCHDOG_CYCLES;
    repeat (watchdog_cycles) @(posedge clk);
    $display("ERROR watchdog: %0d cycles without finishing", watchdog_cycles);
    $display("TEST FAILED");
    $finish;
  end

endmodule

