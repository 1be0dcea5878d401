// Test sequences, the end-of-test checks and the test selection

string test_name;
bit sequence_go;
bit sequence_taken;
int seed;
int packet_count;
int active_queues[$];

// Model counts at the last clear of the block's counters or status bits
int base_drops;
int base_malformed;
int base_headroom_faults;
int base_completions;
int base_failures;
int base_len_irq;
int base_headroom_irq;

task automatic note_counter_base();
  base_drops = gm_drop_count();
  base_malformed = gm_malformed();
  base_headroom_faults = gm_dropped(ADM_DROP_HEADROOM);
  base_completions = cmd_completions;
  base_failures = cmd_failures;
  base_len_irq = gm_malformed();
  base_headroom_irq = gm_dropped(ADM_DROP_HEADROOM);
endtask

function automatic void measured(string line);
  $display("MEASURED %s: %s", test_name, line);
endfunction

function automatic real gbps(longint bytes, longint cycles);
  return cycles == 0 ? 0.0 : 8.0 * bytes * CLOCK_HZ / cycles / 1.0e9;
endfunction

// Lengths: mostly short, some medium, some jumbo, and the edges
function automatic int random_length();
  int edges[13] = '{HEADER_BYTES, 64, 127, 128, 129, 255, 256, 257, 1500, 9088, 9089, 9215, MTU_BYTES};
  case (random_range(RNG_TEST, 0, 9))
    0, 1, 2, 3: return random_range(RNG_TEST, 64, 256);
    4, 5, 6: return random_range(RNG_TEST, 257, 1600);
    7, 8: return random_range(RNG_TEST, 1601, MTU_BYTES);
    default: return edges[random_range(RNG_TEST, 0, 12)];
  endcase
endfunction

function automatic int random_queue();
  return active_queues[random_range(RNG_TEST, 0, active_queues.size() - 1)];
endfunction

// A queue number that no test creates
function automatic int dead_queue();
  int qid;
  do qid = random_range(RNG_TEST, 0, NUM_QUEUES - 1); while (queue_port[qid] >= 0);
  return qid;
endfunction

task automatic create_spread_queues(int count, int first = 0);
  for (int index = 0; index < count; index++) begin
    int qid = first + index;
    create_queue(qid, index % NUM_PORTS, (index / NUM_PORTS) % NUM_CLASSES);
    active_queues.push_back(qid);
  end
  cmd_collect(0);
endtask

task automatic wait_cycles(int count);
  repeat (count) @(posedge clk);
endtask

class test_bodies;
  // End of test: drain, then the idle checks and the block's own counters
  static task finish_test();
    int data;
    int cells;
    int free_cells;
    int waited = 0;
    int irq_expected;

    phase = "draining the traffic";
    wait_ingress_idle();
    ready_all = 1'b1;
    while (gm_outstanding() != 0 || !egress_idle()) begin
      @(posedge clk);
      if (++waited > 400000) fail($sformatf("%0d packets still outstanding after the drain", gm_outstanding()));
    end
    wait_cycles(200);
    phase = "end-of-test checks";
    cmd_collect(0);

    reg_read(REG_BUILD_SIZES, data);
    cells = data[31:16];
    if (cells != NUM_CELLS) tb_error($sformatf("BUILD_SIZES gives %0d cells", cells));
    reg_read(REG_STATUS, data);
    free_cells = data[30:16];
    if (free_cells != cells) tb_error($sformatf("idle with %0d free cells of %0d", free_cells, cells));
    void'(gm_check_idle(cycle, free_cells));

    reg_expect(REG_DROP_COUNT, gm_drop_count() - base_drops, "DROP_COUNT");
    reg_expect(REG_LEN_ERROR_COUNT, gm_malformed() - base_malformed, "LEN_ERROR_COUNT");
    reg_expect(REG_HEADROOM_FAULT_COUNT, gm_dropped(ADM_DROP_HEADROOM) - base_headroom_faults,
               "HEADROOM_FAULT_COUNT");
    irq_expected = 0;
    if (cmd_completions > base_completions) irq_expected |= IRQ_CMD_DONE;
    if (cmd_failures > base_failures) irq_expected |= IRQ_CMD_ERROR;
    if (gm_malformed() > base_len_irq) irq_expected |= IRQ_LEN_ERROR;
    if (gm_dropped(ADM_DROP_HEADROOM) > base_headroom_irq) irq_expected |= IRQ_HEADROOM_FAULT;
    reg_expect(REG_IRQ_STATUS, irq_expected, "IRQ_STATUS");

    void'(gm_final(cycle));
    measured($sformatf("%0d cycles, %0d packets sent, %0d admitted, %0d dropped, %0d malformed, %0d received",
                       cycle, gm_sent(), gm_admitted(), gm_dropped(-1), gm_malformed(), gm_received()));
    $display("tb: ingress %0d packets, egress %0d packets, %0d decisions, %0d releases, %0d APB transfers",
             ingress_packets, egress_packets, adm_events, rel_events, apb_transfers);
    if (gm_errors() != 0 || tb_errors != 0) begin
      fail($sformatf("%0d model errors, %0d testbench errors", gm_errors(), tb_errors));
    end else if (!test_over) begin
      test_over = 1'b1;
      gm_report();
      $display("TEST PASSED");
      $finish;
    end
  endtask
endclass

task automatic finish_test();
  test_bodies::finish_test();
endtask

// Tests

task automatic test_smoke();
  int lengths[12] = '{64, 65, 127, 128, 129, 256, 1000, 1500, 4096, 9215, MTU_BYTES, HEADER_BYTES};
  int data;
  bit slverr;

  reg_expect(REG_ID, 'h4754_4D31, "ID");
  reg_expect(REG_VERSION, 'h0001_0000, "VERSION");
  reg_expect(REG_BUILD_SIZES, NUM_CELLS << 16 | NUM_QUEUES, "BUILD_SIZES");
  reg_expect(REG_BUILD_FEATURES, 'h0008_1000 | int'(PFC_EN) | int'(WRED_EN) << 1 | int'(MCAST_EN) << 2,
             "BUILD_FEATURES");
  reg_expect('h0600, 0, "WRED reserved range");
  apb_transfer(1'b0, 'h0414, 0, 4'h0, data, slverr);
  if (!slverr) tb_error("read of the unmapped word 0x0414 completed without o_pslverr");
  apb_transfer(1'b0, 'h0006, 0, 4'h0, data, slverr);
  if (!slverr) tb_error("read of the unaligned address 0x0006 completed without o_pslverr");
  reg_write(REG_ID, 0);
  apb_transfer(1'b1, REG_CTRL, 1, 4'h3, data, slverr);

  enable_ports(16'h0001);
  create_queue(5, 0, 0);

  // Command checks, each with its own status
  cmd_push(9, 5, MTU_BYTES);
  cmd_push(4, 7, MTU_BYTES);
  cmd_push(OP_CREATE, NUM_QUEUES, MTU_BYTES);
  cmd_push(OP_CREATE, 6 | 16 << 16, MTU_BYTES);
  cmd_push(OP_CREATE, 6 | 8 << 24, MTU_BYTES);
  cmd_push(OP_CREATE, 6, 0);
  cmd_push(OP_CREATE, 6, MTU_BYTES | 8 << 16);
  cmd_push(OP_CREATE, 5, MTU_BYTES);
  cmd_push(OP_MODIFY, 7, MTU_BYTES);
  cmd_push(OP_MODIFY, 5, 4096 | 1 << 16);
  cmd_push(OP_NOP, 0, 0);
  cmd_collect(0);
  if (cmd_failures != 9) tb_error($sformatf("%0d commands failed, expected 9", cmd_failures));
  wait_init_done();

  foreach (lengths[index]) offer(make_packet(5, index % NUM_PORTS, index % NUM_CLASSES, lengths[index], FAULT_NONE));
  wait_ingress_idle();
  while (gm_outstanding() != 0) @(posedge clk);
  measured($sformatf("%0d packets sent, %0d admitted, %0d received", gm_sent(), gm_admitted(), gm_received()));
  if (gm_received() != $size(lengths)) tb_error($sformatf("%0d of %0d packets left", gm_received(), $size(lengths)));
endtask

task automatic test_random();
  int queue_count = 96;

  set_ready_random();
  ingress_gap_per_mille = 300;
  ingress_gap_max = 20;
  ingress_stall_per_mille = 50;
  for (int profile = 0; profile < NUM_PROFILES; profile++)
    reg_write(reg_profile_alpha(profile), random_range(RNG_TEST, 4, 9));
  for (int node = 0; node < 24; node++)
    reg_write(reg_node_cfg(random_range(RNG_TEST, 0, NUM_PORTS - 1), random_range(RNG_TEST, 0, NUM_CLASSES - 1)),
              (random_chance(RNG_TEST, 500) ? NODE_CFG_STRICT : 0) | random_range(RNG_TEST, 256, 20000));
  enable_ports('1);
  for (int index = 0; index < queue_count; index++) begin
    int qid;
    do qid = random_range(RNG_TEST, 0, NUM_QUEUES - 1); while (queue_port[qid] >= 0);
    create_queue(qid, random_range(RNG_TEST, 0, NUM_PORTS - 1), random_range(RNG_TEST, 0, NUM_CLASSES - 1),
                 random_range(RNG_TEST, 64, 2 * MTU_BYTES), random_range(RNG_TEST, 0, NUM_PROFILES - 1));
    active_queues.push_back(qid);
  end
  cmd_collect(0);

  for (int index = 0; index < packet_count; index++) begin
    int qid = random_chance(RNG_TEST, 20) ? dead_queue() : random_queue();
    offer(make_packet(qid, random_range(RNG_TEST, 0, NUM_PORTS - 1), random_range(RNG_TEST, 0, NUM_CLASSES - 1),
                      random_length(), FAULT_NONE));
  end
endtask

task automatic test_b2b64();
  int window = 4000;
  real rates[2][3];

  void'($value$plusargs("window=%d", window));
  enable_ports('1);
  create_spread_queues(NUM_QUEUES < 1024 ? NUM_QUEUES : 1024);

  // First with the ports always ready, so the backlog stays small, then with
  // a backlog of about 1,500 packets built while every port was stalled
  fork
    begin
      while (!stop_traffic)
        offer(make_packet(random_queue(), random_range(RNG_TEST, 0, NUM_PORTS - 1),
                          random_range(RNG_TEST, 0, NUM_CLASSES - 1), 64, FAULT_NONE));
    end
    begin
      while (ingress_packets < 3000) @(posedge clk);
      measure_rates(window, rates[0]);
      set_ready_all(READY_NEVER);
      wait_cycles(1500);
      set_ready_all(READY_ALWAYS);
      wait_cycles(200);
      measure_rates(window, rates[1]);
      stop_traffic = 1'b1;
    end
  join

  for (int run = 0; run < 2; run++) begin
    string label = "with backlog";
    if (run == 0) label = "without backlog";
    measured($sformatf("%0d cycles %s: %.4f packets/cycle taken at ingress, %.4f decisions/cycle, %.4f packets/cycle at egress (target 1)",
                       window, label, rates[run][0], rates[run][1], rates[run][2]));
  end

  // One of each every cycle, read to three decimals over the window
  if (rates[1][0] < 0.9995 || rates[1][1] < 0.9995 || rates[1][2] < 0.9995)
    tb_error("back-to-back 64-byte packets do not make one enqueue and one dequeue every cycle");
endtask

// Packets per cycle taken at the ingress, admission decisions per cycle and
// packets per cycle at the egress over a window
task automatic measure_rates(int window, output real rates[3]);
  longint start_cycle = cycle;
  longint ingress_start = ingress_packets;
  longint decisions_start = adm_events;
  longint egress_start = egress_packets;
  wait_cycles(window);
  rates[0] = real'(ingress_packets - ingress_start) / (cycle - start_cycle);
  rates[1] = real'(adm_events - decisions_start) / (cycle - start_cycle);
  rates[2] = real'(egress_packets - egress_start) / (cycle - start_cycle);
endtask

task automatic test_rate200();
  int window = 200000;
  int warmup = 20000;
  longint start_cycle;
  longint ingress_start, egress_start;
  real offered, carried;

  void'($value$plusargs("window=%d", window));
  enable_ports('1);
  create_spread_queues(NUM_QUEUES < 1024 ? NUM_QUEUES : 1024);
  ingress_bits_per_cycle = 200.0e9 / CLOCK_HZ;

  fork
    begin
      while (!stop_traffic)
        offer(make_packet(random_queue(), random_range(RNG_TEST, 0, NUM_PORTS - 1),
                          random_range(RNG_TEST, 0, NUM_CLASSES - 1), random_range(RNG_TEST, 64, MTU_BYTES),
                          FAULT_NONE));
    end
    begin
      wait_cycles(warmup);
      start_cycle = cycle;
      ingress_start = ingress_bytes;
      egress_start = egress_bytes;
      wait_cycles(window);
      offered = gbps(ingress_bytes - ingress_start, cycle - start_cycle);
      carried = gbps(egress_bytes - egress_start, cycle - start_cycle);
      stop_traffic = 1'b1;
    end
  join

  measured($sformatf("%0d cycles: offered %.2f Gb/s, carried %.2f Gb/s (target 200), %0d drops",
                     window, offered, carried, gm_dropped(-1)));
  if (gm_dropped(-1) != 0) tb_error($sformatf("%0d admissible packets dropped", gm_dropped(-1)));
  // The packets in flight at either end of the window are worth well under
  // 0.5 % of it
  if (carried < 200.0 * 0.995) tb_error($sformatf("carried %.2f Gb/s, target 200", carried));
endtask

task automatic test_malformed();
  fault_e faults[5] = '{FAULT_LENGTH, FAULT_EARLY_LAST, FAULT_NO_LAST, FAULT_KEEP, FAULT_MCAST};
  int data;

  ingress_gap_per_mille = 200;
  ingress_gap_max = 4;
  ingress_stall_per_mille = 50;
  enable_ports('1);
  create_spread_queues(32);
  reg_write(REG_IRQ_ENABLE, IRQ_LEN_ERROR);

  for (int round = 0; round < 2; round++) begin
    for (int index = 0; index < packet_count; index++) begin
      fault_e fault = random_chance(RNG_TEST, 450) ? faults[random_range(RNG_TEST, 0, 4)] : FAULT_NONE;
      int qid = random_chance(RNG_TEST, 50) ? dead_queue() : random_queue();
      // The multicast flag is a fault only in a build without multicast
      if (fault == FAULT_MCAST && MCAST_EN) fault = FAULT_LENGTH;
      offer(make_packet(qid, random_range(RNG_TEST, 0, NUM_PORTS - 1), random_range(RNG_TEST, 0, NUM_CLASSES - 1),
                        random_length(), fault));
    end
    wait_ingress_idle();
    while (gm_outstanding() != 0) @(posedge clk);
    wait_cycles(50);
    if (round == 1) break;

    // Counters and interrupt, then their clears
    reg_expect(REG_LEN_ERROR_COUNT, gm_malformed(), "LEN_ERROR_COUNT");
    reg_expect(REG_DROP_COUNT, gm_drop_count(), "DROP_COUNT");
    reg_read(REG_IRQ_STATUS, data);
    if (!data[2]) tb_error("IRQ_STATUS.LEN_ERROR not set after malformed packets");
    if (irq !== 1'b1) tb_error("o_irq low with LEN_ERROR set and enabled");
    measured($sformatf("%0d sent, %0d malformed, %0d dropped, LEN_ERROR_COUNT read after the first round",
                       gm_sent(), gm_malformed(), gm_dropped(-1)));
    reg_write(REG_IRQ_STATUS, IRQ_LEN_ERROR | IRQ_CMD_DONE);
    @(posedge clk);
    if (irq !== 1'b0) tb_error("o_irq still high after LEN_ERROR was cleared");
    reg_write(REG_LEN_ERROR_COUNT, 0);
    reg_write(REG_DROP_COUNT, 'h1234);
    reg_expect(REG_LEN_ERROR_COUNT, 0, "LEN_ERROR_COUNT after its clear");
    reg_expect(REG_DROP_COUNT, 0, "DROP_COUNT after its clear");
    note_counter_base();
  end
  measured($sformatf("%0d sent, %0d malformed, %0d dropped for a disabled queue", gm_sent(), gm_malformed(),
                     gm_dropped(ADM_DROP_DISABLED)));
  if (gm_malformed() == 0 || gm_dropped(ADM_DROP_DISABLED) == 0) tb_error("the test made no malformed or disabled drops");
endtask

task automatic test_exhaust();
  int pool_of[NUM_CLASSES] = '{0, 0, 0, 0, 1, 1, 2, 3};
  int alpha_of[4] = '{9, 6, 3, 0};

  // Pools: 0 large, 1 with a small (ingress port, priority) limit, 2 lossless
  // with headroom, 3 tiny
  for (int prio = 0; prio < NUM_CLASSES; prio++)
    reg_write(reg_prio(prio, PRIO_MAP), pool_of[prio] | (prio == 6 ? 'h100 : 0));
  reg_write(reg_pool_size(0), NUM_CELLS - 3000);
  reg_write(reg_pool_size(1), 1200);
  reg_write(reg_pool_size(2), 600);
  reg_write(reg_pool_size(3), 200);
  reg_write(reg_prio(5, PRIO_PG_LIMIT), 150);
  reg_write(reg_prio(6, PRIO_XOFF), 100);
  reg_write(reg_prio(6, PRIO_XON), 50);
  reg_write(reg_prio(6, PRIO_HEADROOM), 400);
  for (int profile = 0; profile < 4; profile++) reg_write(reg_profile_alpha(profile), alpha_of[profile]);
  reg_write(REG_IRQ_ENABLE, IRQ_HEADROOM_FAULT);

  // Half the ports never ready while the buffer fills, the rest slow
  for (int port = 0; port < NUM_PORTS; port++)
    if (port < 8) set_ready(port, READY_NEVER);
    else set_ready(port, READY_DUTY, 50);
  enable_ports('1);
  for (int index = 0; index < 64; index++) begin
    create_queue(100 + index, index % NUM_PORTS, index % NUM_CLASSES, MTU_BYTES, index % 4);
    active_queues.push_back(100 + index);
  end
  cmd_collect(0);

  for (int index = 0; index < packet_count; index++) begin
    int prio = random_range(RNG_TEST, 0, NUM_CLASSES - 1);
    int length = random_chance(RNG_TEST, 300) ? 64 : random_range(RNG_TEST, 129, 4096);
    offer(make_packet(random_queue(), random_range(RNG_TEST, 0, prio == 6 ? 1 : 3), prio, length, FAULT_NONE));
  end
  wait_ingress_idle();
  wait_cycles(100);
  measured($sformatf("%0d sent, %0d admitted, %0d dropped (buffer %0d, pool %0d, queue %0d, port and priority %0d, descriptors %0d, headroom %0d)",
                     gm_sent(), gm_admitted(), gm_dropped(-1), gm_dropped(ADM_DROP_BUFFER), gm_dropped(ADM_DROP_POOL),
                     gm_dropped(ADM_DROP_QUEUE), gm_dropped(ADM_DROP_PG), gm_dropped(ADM_DROP_DESC),
                     gm_dropped(ADM_DROP_HEADROOM)));
  if (gm_dropped(ADM_DROP_HEADROOM) != 0 && irq !== 1'b1) tb_error("o_irq low after a headroom overflow");
  if (gm_dropped(ADM_DROP_POOL) == 0 || gm_dropped(ADM_DROP_QUEUE) == 0)
    tb_error("the buffer was not exhausted: no pool or queue threshold drops");

  // Whole buffer: every priority lossy in one pool of every cell, so large
  // packets to the queues of alpha 8 fill the buffer itself
  drain_stalled();
  phase = "filling the whole buffer";
  for (int prio = 0; prio < NUM_CLASSES; prio++) reg_write(reg_prio(prio, PRIO_MAP), 0);
  reg_write(reg_pool_size(0), NUM_CELLS);
  for (int index = 0; index < NUM_CELLS / 40 + 200; index++)
    offer(make_packet(100 + 4 * random_range(RNG_TEST, 0, 15), random_range(RNG_TEST, 0, 3),
                      random_range(RNG_TEST, 0, 5), random_range(RNG_TEST, 2048, MTU_BYTES), FAULT_NONE));

  // Descriptors: a lossless reserve of 7,000 cells holds lossy 64-byte
  // packets off the last descriptors
  drain_stalled();
  phase = "using up the descriptors";
  reg_write(reg_prio(6, PRIO_MAP), 2 | 'h100);
  reg_write(reg_pool_size(0), NUM_CELLS - 3000);
  for (int index = 0; index < NUM_CELLS - 7000 + 200; index++)
    offer(make_packet(100 + 4 * random_range(RNG_TEST, 0, 15), random_range(RNG_TEST, 0, 3),
                      random_range(RNG_TEST, 0, 3), 64, FAULT_NONE));
  wait_ingress_idle();
  wait_cycles(100);
  measured($sformatf("after all phases: %0d sent, %0d dropped (buffer %0d, descriptors %0d)", gm_sent(),
                     gm_dropped(-1), gm_dropped(ADM_DROP_BUFFER), gm_dropped(ADM_DROP_DESC)));
  if (gm_dropped(ADM_DROP_BUFFER) == 0 || gm_dropped(ADM_DROP_DESC) == 0)
    tb_error("no drop for a full buffer or for the descriptors");
endtask

// Let every port send until nothing is left, then stall them all again
task automatic drain_stalled();
  wait_ingress_idle();
  ready_all = 1'b1;
  while (gm_outstanding() != 0) @(posedge clk);
  wait_cycles(50);
  set_ready_all(READY_NEVER);
  ready_all = 1'b0;
endtask

task automatic test_reset();
  packet_t first;
  int data;
  int reset_cycles;
  longint last_not_done = -1;

  set_ready_random();
  ingress_gap_per_mille = 100;
  ingress_gap_max = 10;
  enable_ports('1);
  create_spread_queues(64);

  // Traffic, cut by a reset at a random point
  fork
    begin
      while (!stop_traffic)
        offer(make_packet(random_queue(), random_range(RNG_TEST, 0, NUM_PORTS - 1),
                          random_range(RNG_TEST, 0, NUM_CLASSES - 1), random_length(), FAULT_NONE));
    end
    begin
      wait_cycles(random_range(RNG_TEST, 2000, 6000));
      stop_traffic = 1'b1;
      reset_request = random_range(RNG_TEST, 3, 20);
      reset_cycles = reset_request - 1;
      measured($sformatf("reset for %0d cycles at cycle %0d with %0d packets outstanding", reset_cycles,
                         cycle, gm_outstanding()));

      // The first packet waits in the classifier model through the reset
      send_queue.delete();
      first = make_packet(3, 1, 2, 300, FAULT_NONE);
      send_queue.push_back(first);

      // A write of CTRL whose access phase is the last cycle of the reset.
      // It must end at once with o_pslverr, and the access after reset
      // follows it with no idle cycle.
      @(negedge rst_n);
      repeat (reset_cycles - 2) @(posedge clk);
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= 1'b1;
      paddr <= 16'(REG_CTRL);
      pwdata <= 1;
      pstrb <= 4'hF;
      @(posedge clk);
      penable <= 1'b1;
      @(posedge clk);
      if (pready !== 1'b1 || pslverr !== 1'b1 || prdata !== '0)
        tb_error($sformatf("write of CTRL in reset ended with o_pready %b, o_pslverr %b, o_prdata 0x%08h",
                           pready, pslverr, prdata));
      wait (rst_n);

      // Fresh state behind the reset
      note_counter_base();
      cmd_outstanding = 0;
      cmd_arg0_value = 0;
      cmd_arg1_value = 0;
      active_queues.delete();
      for (int qid = 0; qid < MAX_QUEUES; qid++) begin
        queue_port[qid] = -1;
        queue_class[qid] = -1;
      end
      ingress_first_accept = -1;

      // An APB access and an ingress beat from the first cycle after reset
      phase = "initialization after reset";
      reg_expect(REG_CTRL, 0, "CTRL after a write in reset");
      reg_write(REG_CTRL, 1);
    end
  join

  if (psel_after_reset !== 1'b1) tb_error("the first APB transfer did not start in the first cycle after reset");
  if (valid_after_reset !== 1'b1) tb_error("no ingress beat offered in the first cycle after reset");
  do begin
    reg_read(REG_STATUS, data);
    if (!data[0]) last_not_done = cycle;
  end while (!data[0]);
  if (last_not_done < 0) tb_error("STATUS reported initialization done right after reset");
  measured($sformatf("initialization ended within %0d cycles of reset", cycle - reset_end_cycle));

  phase = "first packet after reset";
  enable_ports('1);
  create_queue(3, 5, 1);
  active_queues.push_back(3);
  cmd_collect(0);
  while (ingress_first_accept < 0) @(posedge clk);
  // The read returns the value of the first access cycle, one before its end
  if (ingress_first_accept <= last_not_done - 1)
    tb_error($sformatf("ingress took a beat at cycle %0d, before STATUS showed initialization done",
                       ingress_first_accept));

  // Traffic again, with the usual checks at the end
  phase = "traffic after reset";
  stop_traffic = 1'b0;
  for (int index = 0; index < 16; index++) create_queue(200 + index, index, index % NUM_CLASSES);
  for (int index = 0; index < 16; index++) active_queues.push_back(200 + index);
  cmd_collect(0);
  for (int index = 0; index < packet_count; index++)
    offer(make_packet(random_queue(), random_range(RNG_TEST, 0, NUM_PORTS - 1),
                      random_range(RNG_TEST, 0, NUM_CLASSES - 1), random_length(), FAULT_NONE));
endtask

task automatic test_strict();
  localparam int PORT = 3;
  localparam int LENGTH = 256;
  int classes[3] = '{7, 6, 2};
  int queues[3] = '{40, 41, 42};
  int window = 40000;
  longint start[3];
  longint sent[3];
  longint total;
  real share[3];
  int turn = 0;
  int thin = 0;

  void'($value$plusargs("window=%d", window));
  reg_write(reg_node_cfg(PORT, 7), NODE_CFG_STRICT | MTU_BYTES);
  reg_write(reg_node_cfg(PORT, 6), NODE_CFG_STRICT | MTU_BYTES);
  set_ready(PORT, READY_DUTY, 250);
  enable_ports(1 << PORT);
  for (int index = 0; index < 3; index++) create_queue(queues[index], PORT, classes[index]);
  cmd_collect(0);

  // Keep every class backlogged: top up a queue whenever it holds few cells
  fork
    begin
      while (!stop_traffic) begin
        int index = turn;
        turn = (turn + 1) % 3;
        if (gm_queue_cells(queues[index]) < 64 && send_queue.size() < 2)
          offer(make_packet(queues[index], 0, classes[index], LENGTH, FAULT_NONE));
        else
          @(posedge clk);
      end
    end
    begin
      while (port_packets[PORT] < 200) @(posedge clk);
      for (int index = 0; index < 3; index++) start[index] = class_packets[PORT][classes[index]];
      repeat (window) begin
        @(posedge clk);
        if (gm_queue_cells(queues[0]) <= 16 || gm_queue_cells(queues[1]) <= 16) thin++;
      end
      for (int index = 0; index < 3; index++) sent[index] = class_packets[PORT][classes[index]] - start[index];
      stop_traffic = 1'b1;
    end
  join

  total = sent[0] + sent[1] + sent[2];
  for (int index = 0; index < 3; index++) share[index] = total == 0 ? 0.0 : real'(sent[index]) / total;
  measured($sformatf("%0d cycles on port %0d at 25 %% ready: %0d packets, class 7 %.3f, class 6 %.3f, class 2 %.3f (class 7 bound 0.80)",
                     window, PORT, total, share[0], share[1], share[2]));
  if (thin != 0) tb_error($sformatf("classes 7 and 6 were not both backlogged in %0d cycles of the window", thin));
  if (total == 0 || share[0] < 0.80) tb_error($sformatf("class 7 sent %.3f of the packets, at least 0.80 expected", share[0]));
endtask

// Deficit round robin on a congested port: three queues of one class with
// different quanta (fair_queues), or three weighted classes with the same
// quantum (fair_classes). Every queue is kept backlogged with packets of 64 to
// 1,500 bytes.
task automatic test_fair(bit classes_mode);
  localparam int PORT = 2;
  int queues[3] = '{60, 61, 62};
  int quanta[3] = '{600, 1500, 3000};
  int classes[3] = '{3, 3, 3};
  int window = 60000;
  int turn = 0;
  longint start[3];
  real served[3];
  string members = "queues of quanta 600, 1500 and 3000";

  void'($value$plusargs("window=%d", window));
  if (classes_mode) begin
    classes = '{1, 2, 4};
    quanta = '{MTU_BYTES, MTU_BYTES, MTU_BYTES};
  end
  set_ready(PORT, READY_DUTY, 250);
  enable_ports(1 << PORT);
  for (int index = 0; index < 3; index++) create_queue(queues[index], PORT, classes[index], quanta[index]);
  cmd_collect(0);

  fork
    begin
      while (!stop_traffic) begin
        int index = turn;
        turn = (turn + 1) % 3;
        if (gm_queue_cells(queues[index]) < 96 && send_queue.size() < 2)
          offer(make_packet(queues[index], 1, classes[index], random_range(RNG_TEST, 64, 1500), FAULT_NONE));
        else
          @(posedge clk);
      end
    end
    begin
      while (port_packets[PORT] < 200) @(posedge clk);
      for (int index = 0; index < 3; index++) start[index] = served_bytes(classes_mode, PORT, classes[index], queues[index]);
      gm_fair_begin(cycle);
      for (int index = 0; index < 3; index++)
        if (classes_mode) gm_fair_add_class(PORT, classes[index]);
        else gm_fair_add(queues[index]);
      wait_cycles(window);
      void'(gm_fair_check(cycle));
      for (int index = 0; index < 3; index++)
        served[index] = real'(served_bytes(classes_mode, PORT, classes[index], queues[index]) - start[index]) / quanta[index];
      stop_traffic = 1'b1;
    end
  join

  if (classes_mode) members = "classes 1, 2 and 4";
  measured($sformatf("%0d cycles on port %0d at 25 %% ready: %s served %.2f, %.2f and %.2f quanta", window, PORT,
                     members, served[0], served[1], served[2]));
endtask

function automatic longint served_bytes(bit classes_mode, int port, int cls, int qid);
  return classes_mode ? class_bytes[port][cls] : queue_bytes[qid];
endfunction

// Service bound of Queues and scheduling, seen at the ports. Ports 4 to 7
// hold one class of three queues, two classes of three queues and one, three
// classes of one queue, and one class of two, with quanta of 128 to 512 bytes
// and one-beat packets of 64 to 128 bytes, so that the egress can carry a
// decision in every cycle. Two queues get one packet only when they are
// empty, so that their activations meet the backlog of the others. With
// +mixed the packets of the backlogged queues run up to 1,500 bytes and
// every quantum is twelve times larger. The bound does not cover that case,
// so the waits are then measured against it and only the fairness bound is
// checked.
localparam int SERVICE_FIRST_PORT = 4;
localparam int SERVICE_PORTS = 4;
localparam int SERVICE_SHORTEST = 64;
localparam int SERVICE_QUEUES = 12;
localparam int SERVICE_APPEND_WAIT = 32;
localparam int SERVICE_ACTIVATION_WAY = 5 + SERVICE_APPEND_WAIT;
localparam int SERVICE_MIXED_SCALE = 12;
localparam int SERVICE_MIXED_LONGEST = 1500;

typedef struct {
  int qid;
  int port;
  int cls;
  int quantum;
  int length_min;
  int length_max;
  bit sparse;
} service_queue_t;

service_queue_t service_set[SERVICE_QUEUES] = '{
  '{80, 4, 1, 256, 64, 128, 1'b0}, '{81, 4, 1, 384, 64, 64, 1'b0}, '{82, 4, 1, 128, 128, 128, 1'b0},
  '{83, 5, 2, 256, 64, 128, 1'b0}, '{84, 5, 2, 128, 64, 64, 1'b0}, '{85, 5, 5, 384, 128, 128, 1'b0},
  '{86, 6, 0, 256, 64, 128, 1'b0}, '{87, 6, 3, 128, 100, 100, 1'b0}, '{88, 6, 6, 512, 64, 128, 1'b0},
  '{89, 7, 4, 200, 64, 128, 1'b0}, '{90, 7, 4, 128, 64, 64, 1'b1}, '{91, 5, 2, 128, 64, 64, 1'b1}};

bit service_mixed;
int service_depth = 48;

// Class quanta of the ports with more than one class
function automatic int service_class_quantum(int port, int cls);
  int quantum = 128;
  if (port == 5) quantum = cls == 2 ? 256 : 512;
  if (port == 6) quantum = cls == 0 ? 128 : cls == 3 ? 256 : 384;
  return service_mixed ? SERVICE_MIXED_SCALE * quantum : quantum;
endfunction

// W for one queue of the set, from the queues that may hold packets during
// its wait: P counts their ports, R their other classes on its port and S
// the other queues of its class
function automatic int service_wait(int index, logic [SERVICE_QUEUES-1:0] present);
  int classes = 1;
  int others = 0;
  int ports = 0;
  bit port_counted[NUM_PORTS];
  bit class_counted[NUM_CLASSES];
  foreach (service_set[other]) begin
    if (other != index && !present[other]) continue;
    if (!port_counted[service_set[other].port]) begin
      port_counted[service_set[other].port] = 1'b1;
      ports++;
    end
    if (other == index || service_set[other].port != service_set[index].port) continue;
    if (service_set[other].cls == service_set[index].cls) begin
      others += (service_set[other].quantum + SERVICE_SHORTEST - 1) / SERVICE_SHORTEST;
    end else if (!class_counted[service_set[other].cls]) begin
      class_counted[service_set[other].cls] = 1'b1;
      classes += (service_class_quantum(service_set[other].port, service_set[other].cls) + SERVICE_SHORTEST - 1)
                 / SERVICE_SHORTEST + 1;
    end
  end
  return (ports + 1) * classes * (1 + others);
endfunction

// Cycles held for forced appends in a wait of the given length plus those
// cycles: at most one in 32 cycles, and at most one for each activation
// that may wait for its append meanwhile
function automatic int service_held(int wait_cycles, int activations);
  int held = 0;
  for (int round = 0; round < 8; round++) begin
    int most = (wait_cycles + held + 31) / 32;
    held = most < activations ? most : activations;
  end
  return held;
endfunction

// Departures of the set's queues: the last ingress beat and the first egress
// beat of each packet, and the waits between first beats of a backlogged
// queue against its bound
int service_index[MAX_QUEUES];
longint service_came_at[int];
longint service_left_at[int];
longint service_last_beat[SERVICE_QUEUES];
bit service_armed[SERVICE_QUEUES];
int service_waits[SERVICE_QUEUES];
int service_worst[SERVICE_QUEUES];
int service_margin[SERVICE_QUEUES];
int service_over[SERVICE_QUEUES];
int service_excess[SERVICE_QUEUES];
int service_bound_low[SERVICE_QUEUES];
int service_bound_high[SERVICE_QUEUES];
int service_held_most[SERVICE_QUEUES];
int service_unarmed[SERVICE_QUEUES];
int service_lookback;
bit service_measuring;
bit service_done;

// Packets that can find their queue empty and so bring an activation: every
// packet of a sparse queue, and a packet of a backlogged queue that comes in
// while 16 or fewer of the queue's packets have come in and not left. More
// than that cannot all have been popped, as a port holds at most eight
// pending packets.
localparam int SERVICE_POPPED_MOST = 16;
int service_activation_seqs[$];
int service_seq_index[int];
int service_packet_index[int];
int service_unsent[SERVICE_QUEUES];

function automatic void service_note_activation(int seq, int index);
  service_activation_seqs.push_back(seq);
  service_seq_index[seq] = index;
endfunction

// Whether a packet was between its last ingress beat and its first egress
// beat in some cycle of the span. Its enqueue, activation, append and pop
// all fall within that time.
function automatic bit service_in_flight(int seq, longint from, longint to);
  if (!service_came_at.exists(seq) || service_came_at[seq] > to) return 1'b0;
  return !service_left_at.exists(seq) || service_left_at[seq] >= from;
endfunction

// The backlogged queues, and the others with a packet in flight in the span
function automatic logic [SERVICE_QUEUES-1:0] service_present(longint from, longint to);
  logic [SERVICE_QUEUES-1:0] present = '0;
  foreach (service_set[index]) present[index] = !service_set[index].sparse;
  foreach (service_activation_seqs[position])
    if (service_in_flight(service_activation_seqs[position], from, to))
      present[service_seq_index[service_activation_seqs[position]]] = 1'b1;
  return present;
endfunction

function automatic int service_activations_in(longint from, longint to);
  int count = 0;
  foreach (service_activation_seqs[position])
    if (service_in_flight(service_activation_seqs[position], from, to)) count++;
  return count;
endfunction

// Activations ahead of a packet's own in the activation lane: those of
// packets that came in before it and had not left when it came in, and no
// more than the eight places of the lane
function automatic int service_activations_ahead(int seq);
  int count = 0;
  longint came = service_came_at[seq];
  foreach (service_activation_seqs[position]) begin
    int other = service_activation_seqs[position];
    if (other != seq && service_came_at.exists(other) && service_came_at[other] < came
        && service_in_flight(other, came, came))
      count++;
  end
  return count < 8 ? count : 8;
endfunction

function automatic void service_arrived(int seq);
  int index;
  service_came_at[seq] = cycle;
  if (!service_packet_index.exists(seq)) return;
  index = service_packet_index[seq];
  if (!service_set[index].sparse && service_unsent[index] <= SERVICE_POPPED_MOST) service_note_activation(seq, index);
  service_unsent[index]++;
endfunction

function automatic void service_prune();
  while (service_activation_seqs.size() > 0) begin
    int seq = service_activation_seqs[0];
    if (!service_left_at.exists(seq) || service_left_at[seq] > cycle - 4000) break;
    void'(service_activation_seqs.pop_front());
  end
endfunction

// One wait between first beats of a backlogged queue. Its first pop came at
// most the lookback before the first beat that opened the wait.
function automatic void service_check_wait(int index, int spread);
  longint from = service_last_beat[index] - service_lookback;
  int waited = int'(cycle - service_last_beat[index]);
  int wait_bound = service_wait(index, service_present(from, cycle));
  int held = service_held(wait_bound, service_activations_in(from, cycle));
  int bound = 1 + wait_bound + held + spread;
  service_waits[index]++;
  if (waited > service_worst[index]) service_worst[index] = waited;
  if (bound - waited < service_margin[index]) service_margin[index] = bound - waited;
  if (bound < service_bound_low[index]) service_bound_low[index] = bound;
  if (bound > service_bound_high[index]) service_bound_high[index] = bound;
  if (held > service_held_most[index]) service_held_most[index] = held;
  if (waited <= bound) return;
  service_over[index]++;
  if (waited - bound > service_excess[index]) service_excess[index] = waited - bound;
  if (!service_mixed)
    tb_error($sformatf("queue %0d: first beats %0d cycles apart, bound %0d (W %0d, %0d held cycles)",
                       service_set[index].qid, waited, bound, wait_bound, held));
endfunction

task automatic service_monitor(int spread);
  bit in_packet[NUM_PORTS];
  bit in_ingress;
  int ingress_seq;
  while (!service_done) begin
    @(posedge clk);
    if (s_tvalid === 1'b1 && s_tready === 1'b1) begin
      if (!in_ingress) ingress_seq = int'(s_tdata[31:0]);
      in_ingress = s_tlast !== 1'b1;
      if (!in_ingress) service_arrived(ingress_seq);
    end
    if (cycle % 1024 == 0) service_prune();
    if (m_tvalid !== 1'b1 || $isunknown(m_tdest)) continue;
    if (!in_packet[m_tdest] && m_tdata[47:32] < MAX_QUEUES && service_index[m_tdata[47:32]] >= 0) begin
      int qid = int'(m_tdata[47:32]);
      int index = service_index[qid];
      service_left_at[int'(m_tdata[31:0])] = cycle;
      if (service_packet_index.exists(int'(m_tdata[31:0]))) service_unsent[index]--;
      if (service_measuring && service_armed[index]) service_check_wait(index, spread);
      // The queue still holds packets while the model counts more cells than
      // can be pending at the egress or on their way in
      service_armed[index] = !service_set[index].sparse && gm_queue_cells(qid) > service_depth / 2;
      if (service_measuring && !service_set[index].sparse && !service_armed[index]) service_unarmed[index]++;
      service_last_beat[index] = cycle;
    end
    in_packet[m_tdest] = m_tlast !== 1'b1;
  end
endtask

// Keeps each backlogged queue of the set at its depth, one queue after the
// other. It leaves room in the classifier model, so that a packet to an
// empty queue is taken without waiting for the feed.
task automatic service_feed();
  int next = 0;
  while (!stop_traffic) begin
    bit offered = 1'b0;
    for (int tries = 0; tries < SERVICE_QUEUES && !offered && send_queue.size() < 2; tries++) begin
      int index = next;
      service_queue_t member = service_set[index];
      packet_t packet;
      next = (next + 1) % SERVICE_QUEUES;
      if (member.sparse || gm_queue_cells(member.qid) >= service_depth) continue;
      packet = make_packet(member.qid, 1, 0, random_range(RNG_TEST, member.length_min, member.length_max),
                           FAULT_NONE);
      service_packet_index[packet.seq] = index;
      offer(packet);
      offered = 1'b1;
    end
    if (!offered) @(posedge clk);
  end
endtask

// One packet to an empty queue, and the cycles from its last ingress beat to
// its first egress beat
task automatic service_lone_packet(int index, output int latency, output int seq);
  packet_t packet = make_packet(service_set[index].qid, 1, 0, service_set[index].length_min, FAULT_NONE);
  int waited = 0;
  latency = -1;
  seq = packet.seq;
  if (stop_traffic) return;
  service_packet_index[packet.seq] = index;
  service_note_activation(packet.seq, index);
  offer(packet);
  while (!service_left_at.exists(packet.seq) && waited++ < 5000) @(posedge clk);
  if (!service_left_at.exists(packet.seq) || !service_came_at.exists(packet.seq)) begin
    tb_error($sformatf("queue %0d: packet %0d not seen in and out", service_set[index].qid, packet.seq));
    return;
  end
  latency = int'(service_left_at[packet.seq] - service_came_at[packet.seq]);
endtask

task automatic test_service();
  int window = 20000;
  // Two first beats differ in delay by up to 4 cycles either way, and by the
  // one-beat packets that other ports hold pending ahead on the shared stream
  int spread = 2 * 4 + SERVICE_PORTS * 8 - 1;
  int idle_latency[SERVICE_QUEUES];
  int activations[SERVICE_QUEUES];
  int worst_first[SERVICE_QUEUES];
  int first_margin[SERVICE_QUEUES];
  int first_over[SERVICE_QUEUES];
  int first_excess[SERVICE_QUEUES];
  int worst_ahead[SERVICE_QUEUES];
  int fair_errors = 0;
  logic [NUM_PORTS-1:0] ports = ((1 << SERVICE_PORTS) - 1) << SERVICE_FIRST_PORT;

  void'($value$plusargs("window=%d", window));
  service_mixed = $test$plusargs("mixed");
  if (service_mixed) begin
    service_depth = 240;
    foreach (service_set[index]) begin
      service_set[index].quantum *= SERVICE_MIXED_SCALE;
      if (!service_set[index].sparse) service_set[index].length_max = SERVICE_MIXED_LONGEST;
    end
  end
  foreach (service_index[qid]) service_index[qid] = -1;
  enable_ports(ports);
  for (int port = 5; port <= 6; port++)
    for (int cls = 0; cls < NUM_CLASSES; cls++) reg_write(reg_node_cfg(port, cls), service_class_quantum(port, cls));
  foreach (service_set[index]) begin
    create_queue(service_set[index].qid, service_set[index].port, service_set[index].cls, service_set[index].quantum);
    service_index[service_set[index].qid] = index;
    service_margin[index] = 1 << 30;
    service_bound_low[index] = 1 << 30;
    first_margin[index] = 1 << 30;
  end
  cmd_collect(0);
  service_measuring = 1'b0;
  service_done = 1'b0;

  fork
    service_monitor(spread);
    begin
      // The way of a lone packet through the idle block, which the first
      // beat after an activation under load may exceed by 5 cycles, W and
      // the spread of the egress. Its way in is taken to be the same, since
      // the ingress is never stalled here.
      phase = "lone packets on the idle block";
      service_lookback = 0;
      foreach (service_set[index]) begin
        if (!service_set[index].sparse) continue;
        idle_latency[index] = 0;
        repeat (4) begin
          int latency;
          int seq;
          service_lone_packet(index, latency, seq);
          if (latency > idle_latency[index]) idle_latency[index] = latency;
          wait_cycles(20);
        end
        if (idle_latency[index] > service_lookback) service_lookback = idle_latency[index];
      end
      // The delay from a pop to its first beat, at most
      service_lookback += spread;

      // The backlog fills while the scheduler serves none of the ports
      phase = "filling the queues";
      for (int port = 0; port < NUM_PORTS; port++) if (ports[port]) reg_write(reg_port_cfg(port), PORT_CFG_RESET);
      stop_traffic = 1'b0;
      fork
        service_feed();
      join_none
      wait_cycles(SERVICE_QUEUES * service_depth + 200);
      for (int port = 0; port < NUM_PORTS; port++) if (ports[port]) reg_write(reg_port_cfg(port), PORT_CFG_RESET | 1);
      wait_cycles(200);

      phase = "service bound";
      service_measuring = 1'b1;
      if (service_mixed) begin
        gm_fair_begin(cycle);
        foreach (service_set[index])
          if (service_set[index].port == 4) gm_fair_add(service_set[index].qid);
      end
      foreach (service_set[index])
        if (service_set[index].sparse)
          fork
            automatic int member = index;
            while (service_measuring) begin
              int latency;
              int seq;
              int late;
              int ahead;
              int wait_bound;
              int held;
              int bound;
              wait_cycles(random_range(RNG_TEST, 1, 40));
              if (!service_measuring) break;
              service_lone_packet(member, latency, seq);
              if (latency < 0) continue;
              late = latency - idle_latency[member];
              ahead = service_activations_ahead(seq);
              wait_bound = service_wait(member, service_present(service_came_at[seq], service_left_at[seq]));
              held = service_held(6 + SERVICE_APPEND_WAIT + wait_bound + (SERVICE_APPEND_WAIT + 1) * ahead,
                                  service_activations_in(service_came_at[seq], service_left_at[seq]));
              bound = SERVICE_ACTIVATION_WAY + wait_bound + held + (SERVICE_APPEND_WAIT + 1) * ahead + spread;
              activations[member]++;
              if (late > worst_first[member]) worst_first[member] = late;
              if (bound - late < first_margin[member]) first_margin[member] = bound - late;
              if (ahead > worst_ahead[member]) worst_ahead[member] = ahead;
              if (late > bound) begin
                first_over[member]++;
                if (late - bound > first_excess[member]) first_excess[member] = late - bound;
                if (!service_mixed)
                  tb_error($sformatf("queue %0d: first beat after an activation %0d cycles later than on the idle block, bound %0d (W %0d, %0d held cycles, %0d activations ahead)",
                                     service_set[member].qid, late, bound, wait_bound, held, ahead));
              end
            end
          join_none
      wait_cycles(window);
      if (service_mixed) fair_errors = gm_fair_check(cycle);
      service_measuring = 1'b0;
      stop_traffic = 1'b1;
      wait fork;
      service_done = 1'b1;
    end
  join

  foreach (service_set[index]) begin
    int qid = service_set[index].qid;
    if (service_set[index].sparse) begin
      measured($sformatf("queue %0d (port %0d, class %0d, quantum %0d): %0d first beats after an activation at most %0d cycles later than the %0d of the idle block, least margin %0d to the bound 5 + 32 + W + held cycles + 33 per activation ahead + %0d of egress spread, %0d over it by up to %0d, up to %0d activations ahead",
                         qid, service_set[index].port, service_set[index].cls, service_set[index].quantum,
                         activations[index], worst_first[index], idle_latency[index], first_margin[index], spread,
                         first_over[index], first_excess[index], worst_ahead[index]));
      if (activations[index] < 50) tb_error($sformatf("queue %0d had only %0d activations", qid, activations[index]));
    end else begin
      measured($sformatf("queue %0d (port %0d, class %0d, quantum %0d, packets of %0d to %0d bytes): %0d waits between first beats of at most %0d cycles, least margin %0d to the bound 1 + W + held cycles + %0d of egress spread (%0d to %0d, up to %0d held), %0d over it by up to %0d, %0d first beats with too few cells behind them to check the next",
                         qid, service_set[index].port, service_set[index].cls, service_set[index].quantum,
                         service_set[index].length_min, service_set[index].length_max, service_waits[index],
                         service_worst[index], service_margin[index], spread, service_bound_low[index],
                         service_bound_high[index], service_held_most[index], service_over[index],
                         service_excess[index], service_unarmed[index]));
      if (service_waits[index] < (service_mixed ? 100 : 200))
        tb_error($sformatf("queue %0d had only %0d waits checked", qid, service_waits[index]));
    end
  end
  if (service_mixed) begin
    measured($sformatf("fairness of the three queues of port 4 over %0d cycles: %0d errors", window, fair_errors));
    if (fair_errors != 0) tb_error("fairness check failed among the queues of port 4");
  end
endtask

// Packets to a lone queue, one at a time, each offered so that its
// activation is still on its way to the class list when the check of
// scheduled queues visits the queue, at two visits a whole walk apart. The
// queue is listed and served between the visits, so the check must pass.
// The visits are read from the check's own walk.
int members_qid = -1;
bit members_seen;
int members_first;
int members_last;
int members_visits;
int members_hits;

`ifndef GTM_NETLIST
always @(posedge clk)
  if (members_qid >= 0) begin
    automatic bit away_from_lists = dut.u_members_check.i_enq_count[members_qid]
        != dut.u_members_check.i_deq_count[members_qid]
        && !dut.u_members_check.i_listed[members_qid] && !dut.u_members_check.i_away[members_qid];
    if (away_from_lists) begin
      if (!members_seen) members_first = int'(dut.u_members_check.walk_r);
      members_last = int'(dut.u_members_check.walk_r);
      members_seen = 1'b1;
    end
    if (int'(dut.u_members_check.walk_r) == members_qid) begin
      members_visits++;
      if (away_from_lists) members_hits++;
    end
  end
`endif

task automatic test_members();
  localparam int QID = 77;
  localparam int PORT = 3;
  localparam int WALK = NUM_QUEUES;
  int start;
  int shift;
  int visits;
  longint sent;

`ifdef GTM_NETLIST
  fail("the test reads the check of scheduled queues, which the netlist has not");
`else
  enable_ports(1 << PORT);
  create_queue(QID, PORT, 0);
  cmd_collect(0);

  // Where in the walk a packet offered at a known step is on its way
  phase = "way of an activation";
  start = (int'(dut.u_members_check.walk_r) + 100) % WALK;
  members_qid = QID;
  while (int'(dut.u_members_check.walk_r) != start) @(posedge clk);
  sent = queue_bytes[QID];
  offer(make_packet(QID, 1, 0, 64, FAULT_NONE));
  while (queue_bytes[QID] < sent + 64) @(posedge clk);
  if (!members_seen) fail($sformatf("queue %0d was never seen on its way to its list", QID));
  $display("queue %0d offered at step %0d was on its way from step %0d to %0d", QID, start,
           members_first, members_last);

  // Offer each packet so that the middle of that way meets the visit
  shift = ((members_first + members_last) / 2 - start + WALK) % WALK;
  phase = "activations met by the walk";
  members_hits = 0;
  repeat (2) begin
    visits = members_visits;
    while (int'(dut.u_members_check.walk_r) != (QID - shift + WALK) % WALK) @(posedge clk);
    sent = queue_bytes[QID];
    offer(make_packet(QID, 1, 0, 64, FAULT_NONE));
    while (queue_bytes[QID] < sent + 64 || members_visits == visits) @(posedge clk);
  end
  members_qid = -1;
  measured($sformatf("%0d of 2 visits of the check found queue %0d on its way to its list", members_hits, QID));
  if (members_hits != 2)
    tb_error($sformatf("only %0d of 2 visits found queue %0d on its way to its list", members_hits, QID));
`endif
endtask

// Selection
initial begin
  if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("packets=%d", packet_count)) packet_count = 2000;
  void'($value$plusargs("watchdog=%d", watchdog_cycles));
  seed_random(seed);
  gm_init(NUM_QUEUES, NUM_CELLS);
  for (int qid = 0; qid < MAX_QUEUES; qid++) begin
    queue_port[qid] = -1;
    queue_class[qid] = -1;
  end
  set_ready_all(READY_ALWAYS);
  ingress_first_accept = -1;
  $display("test %s, seed %0d, %0d queues, %0d cells", test_name, seed, NUM_QUEUES, NUM_CELLS);

  @(reset_released);
  probe_units();
  phase = "test sequence";
  sequence_go = 1'b1;
  @(negedge clk);
  if (!sequence_taken) fail($sformatf("unknown test %s", test_name));
end
