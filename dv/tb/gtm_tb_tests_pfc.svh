// Flow-control tests

// Keep a queue backlogged from one (ingress port, priority) until the test
// stops its traffic. The queues that a test keeps backlogged take turns, so
// that the first one started does not take every free place.
int backlog_members;
int backlog_turn;
bit backlog_hold;

task automatic keep_backlogged(int qid, int iport, int prio, int length_min, int length_max, int cells);
  int member = backlog_members++;
  while (!stop_traffic) begin
    wait (backlog_turn % backlog_members == member || stop_traffic);
    if (stop_traffic) break;
    if (backlog_hold) begin
      @(posedge clk);
      continue;
    end
    if (gm_queue_cells(qid) < cells && send_queue.size() < 2) begin
      offer(make_packet(qid, iport, prio, random_range(RNG_TEST, length_min, length_max), FAULT_NONE));
      backlog_turn++;
    end else if (gm_queue_cells(qid) >= cells) begin
      backlog_turn++;
      @(posedge clk);
    end else begin
      @(posedge clk);
    end
  end
endtask

// Ready duty in per mille for a port of the given speed in Mb/s, at one beat
// of 1,024 bits per cycle
function automatic int speed_duty(int speed);
  return (speed + 217) / 435;
endfunction

// Wait for the next first beat of (port, class), or give up after a limit
task automatic wait_first_beat(int port, int cls, int limit, output bit seen);
  longint count = first_beats[port][cls];
  int waited = 0;
  seen = 1'b0;
  while (waited < limit) begin
    @(posedge clk);
    waited++;
    if (first_beats[port][cls] != count) begin
      seen = 1'b1;
      return;
    end
  end
endtask

// Pause stop latency around packet commits on ports of 25, 50 and 100 Gb/s,
// then expiry against a zero-quanta resume at each speed
task automatic test_pfc_stop();
  localparam int CLASS = 5;
  localparam int OTHER = 1;
  int ports[3] = '{1, 2, 3};
  int speeds[3] = '{25000, 50000, 100000};
  int rounds = 40;
  int expiry_rounds = 6;
  bit seen;

  void'($value$plusargs("rounds=%d", rounds));
  enable_ports(16'h000E);
  for (int index = 0; index < 3; index++) begin
    port_pfc_write(ports[index], speeds[index]);
    create_queue(70 + index, ports[index], CLASS);
    create_queue(75 + index, ports[index], OTHER);
    set_ready(ports[index], READY_DUTY, speed_duty(speeds[index]));
  end
  cmd_collect(0);

  fork
    keep_backlogged(70, 0, CLASS, 64, 600, 24);
    keep_backlogged(71, 1, CLASS, 64, 600, 24);
    keep_backlogged(72, 2, CLASS, 64, 600, 24);
    keep_backlogged(75, 3, OTHER, 64, 600, 24);
    keep_backlogged(76, 4, OTHER, 64, 600, 24);
    keep_backlogged(77, 5, OTHER, 64, 600, 24);
    begin
      // Pauses around commits, each ended by a zero-quanta frame
      phase = "pauses around commits";
      fork
        pause_rounds(ports[0], CLASS, rounds);
        pause_rounds(ports[1], CLASS, rounds);
        pause_rounds(ports[2], CLASS, rounds);
      join
      measured($sformatf("%0d pauses on ports of 25, 50 and 100 Gb/s: %0d first beats of the paused class after its frame, the latest %0d cycles after it (target at most 12)",
                         3 * rounds, gm_pfc_stop_count(), gm_pfc_stop_worst()));

      // Expiry: one port at a time with everything else paused, ready held
      // high, so that the start after a pause ends takes the same path
      phase = "expiry against resume";
      for (int index = 0; index < 3; index++) begin
        pfc_send(ports[index], 1 << CLASS | 1 << OTHER, 65535);
        set_ready(ports[index], READY_ALWAYS);
      end
      wait_cycles(400);
      gm_pfc_lift_clear();
      for (int index = 0; index < 3; index++) begin
        for (int round = 0; round < expiry_rounds; round++) begin
          settle_paused(ports[index], CLASS);
          pfc_send(ports[index], 1 << CLASS, 0);
          wait_first_beat(ports[index], CLASS, 2000, seen);
          if (!seen) tb_error($sformatf("no start on port %0d after a zero-quanta frame", ports[index]));

          settle_paused(ports[index], CLASS);
          pfc_send(ports[index], 1 << CLASS, random_range(RNG_TEST, 20, 400));
          wait_first_beat(ports[index], CLASS, 4000, seen);
          if (!seen) tb_error($sformatf("no start on port %0d after a pause expired", ports[index]));
        end
        backlog_hold = 1'b0;
        report_expiry(ports[index], speeds[index]);
      end
      stop_traffic = 1'b1;
      for (int index = 0; index < 3; index++) pfc_send(ports[index], 1 << CLASS | 1 << OTHER, 0);
    end
  join
  if (gm_pfc_late_starts() != 0) tb_error($sformatf("%0d first beats of paused classes after the bound", gm_pfc_late_starts()));
endtask

// Each frame follows a first beat of the class by an offset that steps
// through 0 to 59 cycles, so that frames land at every point between one
// start and the next, and so around the commit of the next packet
task automatic pause_rounds(int port, int cls, int rounds);
  bit seen;
  for (int round = 0; round < rounds; round++) begin
    wait_first_beat(port, cls, 4000, seen);
    wait_cycles(round * 7 % 60);
    pfc_send(port, 1 << cls, 4000);
    wait_cycles(random_range(RNG_TEST, 30, 200));
    pfc_send(port, 1 << cls, 0);
  end
endtask

// Bring a class to the same state before each measured end of a pause: its
// pending entries filled behind a stalled port, then paused, so that its
// fetched packets are cancelled, and the port ready again. The ingress stays
// quiet until the caller has seen the next start, because enqueues around
// the end of the pause change its latency by a cycle or two.
task automatic settle_paused(int port, int cls);
  backlog_hold = 1'b0;
  set_ready(port, READY_NEVER);
  pfc_send(port, 1 << cls, 0);
  wait_cycles(150);
  pfc_send(port, 1 << cls, 65535);
  wait_cycles(20);
  set_ready(port, READY_ALWAYS);
  backlog_hold = 1'b1;
  wait_cycles(200);
endtask

// Expiry error: the start after an expiry, timed from the exact quanta time,
// against the start after a zero-quanta frame, timed from the frame
task automatic report_expiry(int port, int speed);
  real expiry_low = gm_pfc_lift_latency(port, 1, 0);
  real expiry_high = gm_pfc_lift_latency(port, 1, 1);
  real resume_low = gm_pfc_lift_latency(port, 2, 0);
  real resume_high = gm_pfc_lift_latency(port, 2, 1);
  real error_low = expiry_low - resume_high;
  real error_high = expiry_high - resume_low;

  measured($sformatf("expiry at %0d Mb/s over %0d pauses: pause ends %.3f to %.3f cycles after the exact quanta time (target within 1), start %.3f to %.3f cycles after the exact time, %.0f to %.0f after a zero-quanta frame",
                     speed, gm_pfc_lift_count(port, 1), error_low, error_high, expiry_low, expiry_high,
                     resume_low, resume_high));
  if (gm_pfc_lift_count(port, 1) == 0 || gm_pfc_lift_count(port, 2) == 0)
    tb_error($sformatf("port %0d: no expiry or resume was measured", port));
  else if (error_low < -1.0 || error_high > 1.0)
    tb_error($sformatf("port %0d: expiry %.3f to %.3f cycles from the exact quanta time", port, error_low, error_high));
endtask

// Zero quanta while a jumbo packet of the class is half sent, and new frames
// that reload a running pause
task automatic test_pfc_resume();
  localparam int PORT = 4;
  localparam int CLASS = 6;
  int rounds = 10;
  int worst_gap = 0;
  bit seen;

  void'($value$plusargs("rounds=%d", rounds));
  enable_ports(1 << PORT);
  create_queue(80, PORT, CLASS);
  cmd_collect(0);

  fork
    keep_backlogged(80, 2, CLASS, MTU_BYTES, MTU_BYTES, 300);
    begin
      phase = "zero quanta mid-packet";
      repeat (rounds) begin
        longint resume_cycle;
        longint tlast_before;
        int gap;

        wait_first_beat(PORT, CLASS, 5000, seen);
        wait_cycles(random_range(RNG_TEST, 2, 30));
        pfc_send(PORT, 1 << CLASS, 3000);
        wait_cycles(random_range(RNG_TEST, 4, 25));
        tlast_before = last_tlast_cycle[PORT];
        pfc_send(PORT, 1 << CLASS, 0);
        resume_cycle = cycle + 1;
        wait_first_beat(PORT, CLASS, 7000, seen);
        if (last_tlast_cycle[PORT] == tlast_before) tb_error("the packet under way did not finish before the next one");
        gap = int'(cycle - resume_cycle);
        if (gap > worst_gap) worst_gap = gap;
        // 3,000 quanta at 100 Gb/s hold the class for 6,528 cycles
        if (!seen || gap > 200) tb_error($sformatf("class did not resume at once: next start %0d cycles after the zero-quanta frame", gap));
      end
      measured($sformatf("%0d zero-quanta frames mid-packet: next start at most %0d cycles after the frame (a pause of 3,000 quanta is 6,528 cycles)",
                         rounds, worst_gap));

      // Reload: a second frame replaces the timer, longer or shorter
      phase = "pause reloaded";
      gm_pfc_lift_clear();
      // Every pause ends at least 300 cycles after the packet under way
      // started, so that the start after it takes the same path whether
      // the pause expired or was ended by a frame. 400 quanta are 870.4
      // cycles, so a reload of 150 to 600 quanta after 30 to 300 cycles
      // shortens some pauses and lengthens others.
      repeat (rounds) begin
        pfc_send(PORT, 1 << CLASS, 400);
        wait_cycles(random_range(RNG_TEST, 30, 300));
        pfc_send(PORT, 1 << CLASS, random_range(RNG_TEST, 150, 600));
        wait_first_beat(PORT, CLASS, 5000, seen);
        if (!seen) tb_error("no start after a reloaded pause");
        pfc_send(PORT, 1 << CLASS, 1000);
        wait_cycles(random_range(RNG_TEST, 300, 400));
        pfc_send(PORT, 1 << CLASS, 0);
        wait_first_beat(PORT, CLASS, 5000, seen);
        if (!seen) tb_error("no start after a zero-quanta frame");
      end
      report_expiry(PORT, 100000);
      stop_traffic = 1'b1;
    end
  join
endtask

// Eight (ingress port, priority) pairs congest one lossless pool that fills
// while each pair is below its XOFF point. The link partners stop a pair
// xoff_answer_delay cycles after its XOFF rises.
task automatic test_pfc_lossless();
  localparam int PRIO = 3;
  localparam int POOL = 1;
  int headroom;
  int sent = 0;
  int pair = 0;
  int peak[8];
  int took_headroom = 0;
  int peak_max = 0;

  void'($value$plusargs("answer=%d", xoff_answer_delay));
  // Cells a pair can still send after its XOFF: the answer delay at one beat
  // per cycle, four packets waiting in the classifier model, one under way and
  // the ingress beat buffer
  headroom = xoff_answer_delay + 5 * 12 + 16 + 16;
  reg_write(reg_prio(PRIO, PRIO_MAP), POOL | 'h100);
  reg_write(reg_pool_size(POOL), 400);
  reg_write(reg_prio(PRIO, PRIO_XOFF), 100);
  reg_write(reg_prio(PRIO, PRIO_XON), 80);
  reg_write(reg_prio(PRIO, PRIO_HEADROOM), headroom);
  reg_write(REG_IRQ_ENABLE, IRQ_HEADROOM_FAULT);
  enable_ports(16'h0F00);
  for (int port = 8; port < 12; port++) set_ready(port, READY_DUTY, 40);
  for (int index = 0; index < 8; index++) create_queue(90 + index, 8 + index % 4, PRIO);
  cmd_collect(0);

  phase = "eight lossless pairs";
  fork
    while (sent < packet_count) begin
      int tries = 0;
      while (partner_paused(pair, PRIO) && tries < 8) begin
        pair = (pair + 1) % 8;
        tries++;
      end
      if (tries == 8 || send_queue.size() >= 2) begin
        @(posedge clk);
      end else begin
        offer(make_packet(90 + pair, pair, PRIO, random_range(RNG_TEST, 64, 1500), FAULT_NONE));
        sent++;
        pair = (pair + 1) % 8;
      end
    end
    while (sent < packet_count) begin
      @(posedge clk);
      for (int index = 0; index < 8; index++)
        if (gm_headroom_cells(index, PRIO) > peak[index]) peak[index] = gm_headroom_cells(index, PRIO);
    end
  join

  for (int index = 0; index < 8; index++) begin
    if (peak[index] > 0) took_headroom++;
    if (peak[index] > peak_max) peak_max = peak[index];
  end
  if (PFC_EN)
    measured($sformatf("8 pairs, pool 400, XOFF 100, answer after %0d cycles: %0d packets, %0d pairs took headroom, peak %0d of %0d headroom cells, %0d XOFF rises, %0d drops (target 0)",
                       xoff_answer_delay, sent, took_headroom, peak_max, headroom, xoff_rises_seen, gm_dropped(-1)));
  else
    measured($sformatf("8 pairs without flow control: %0d packets, %0d XOFF rises (target 0), %0d headroom overflows, as no pause answers",
                       sent, xoff_rises_seen, gm_dropped(ADM_DROP_HEADROOM)));
  if (PFC_EN) begin
    if (gm_dropped(-1) != 0) tb_error($sformatf("%0d lossless packets dropped", gm_dropped(-1)));
    if (took_headroom < 8) tb_error($sformatf("only %0d pairs took headroom, so the pool did not fill below XOFF", took_headroom));
    if (xoff_rises_seen == 0) tb_error("no XOFF was raised");
  end else if (xoff_rises_seen != 0) begin
    tb_error("o_pfc_xoff rose in a build without flow control");
  end
endtask

// Fetched packets that have not started when their class is paused: every
// packet leaves once and in order, the other class of the port carries on
task automatic test_pfc_unstarted();
  localparam int PORT = 5;
  localparam int PAUSED = 2;
  localparam int LOSSY = 1;
  int rounds = 6;
  longint lossy_before;

  void'($value$plusargs("rounds=%d", rounds));
  // The lossless priority gets a pool of its own, so that its reserve leaves
  // descriptors to the lossy class
  reg_write(reg_prio(PAUSED, PRIO_MAP), 1 | 'h100);
  reg_write(reg_pool_size(1), 2000);
  enable_ports(1 << PORT);
  create_queue(100, PORT, PAUSED);
  create_queue(101, PORT, LOSSY);
  cmd_collect(0);

  for (int round = 0; round < rounds; round++) begin
    phase = $sformatf("unstarted packets, round %0d", round);
    set_ready(PORT, READY_NEVER);
    repeat (12) offer(make_packet(100, 0, PAUSED, random_range(RNG_TEST, 64, round < 3 ? 128 : 400), FAULT_NONE));
    repeat (6) offer(make_packet(101, 1, LOSSY, 64, FAULT_NONE));
    wait_ingress_idle();
    wait_cycles(400);

    lossy_before = first_beats[PORT][LOSSY];
    pfc_send(PORT, 1 << PAUSED, round % 2 == 0 ? 2000 : 300);
    wait_cycles(random_range(RNG_TEST, 0, 14));
    if (round >= 4) set_ready(PORT, READY_DUTY, 500);
    else set_ready(PORT, READY_ALWAYS);
    wait_cycles(500);
    if (first_beats[PORT][LOSSY] - lossy_before != 6)
      tb_error($sformatf("the lossy class sent %0d of 6 packets while the other class was paused",
                         first_beats[PORT][LOSSY] - lossy_before));
    if (round % 2 == 0) pfc_send(PORT, 1 << PAUSED, 0);
    while (gm_outstanding() != 0) @(posedge clk);
    wait_cycles(50);
  end
  measured($sformatf("%0d rounds of 12 fetched packets paused with the port stalled: %0d late first beats, every packet left once and in order at the end checks",
                     rounds, gm_pfc_late_starts()));
endtask

// Two lossless classes paused and refreshed while a lossy class of the same
// port stays backlogged: the lossy class keeps its rate
task automatic test_pfc_lossy();
  localparam int PORT = 6;
  int window = 6000;
  longint start_bytes;
  real alone;
  real beside;

  void'($value$plusargs("window=%d", window));
  reg_write(reg_prio(5, PRIO_MAP), 1 | 'h100);
  reg_write(reg_prio(4, PRIO_MAP), 1 | 'h100);
  reg_write(reg_pool_size(1), 2000);
  enable_ports(1 << PORT);
  create_queue(110, PORT, 5);
  create_queue(111, PORT, 4);
  create_queue(112, PORT, 1);
  cmd_collect(0);

  fork
    keep_backlogged(112, 0, 1, 256, 256, 64);
    begin
      phase = "lossy class alone";
      wait_cycles(1000);
      start_bytes = class_bytes[PORT][1];
      wait_cycles(window);
      alone = gbps(class_bytes[PORT][1] - start_bytes, window);

      // The lossless classes fill their pending entries behind a stalled port
      phase = "lossless classes paused";
      set_ready(PORT, READY_NEVER);
      repeat (24) begin
        offer(make_packet(110, 1, 5, 512, FAULT_NONE));
        offer(make_packet(111, 2, 4, 512, FAULT_NONE));
      end
      wait_cycles(600);
      pfc_send(PORT, 1 << 5 | 1 << 4, 1000);
      wait_cycles(20);
      set_ready(PORT, READY_ALWAYS);
      fork
        begin
          // 1,000 quanta at 100 Gb/s last 2,176 cycles, so refresh every 1,500
          for (int elapsed = 0; elapsed < window + 1500; elapsed += 1500) begin
            wait_cycles(1500);
            pfc_send(PORT, 1 << 5 | 1 << 4, 1000);
          end
        end
        begin
          wait_cycles(1000);
          start_bytes = class_bytes[PORT][1];
          wait_cycles(window);
          beside = gbps(class_bytes[PORT][1] - start_bytes, window);
        end
      join
      if (first_beats[PORT][5] != 0 || first_beats[PORT][4] != 0)
        tb_error("a paused lossless class sent during its refreshed pause");
      stop_traffic = 1'b1;
      pfc_send(PORT, 1 << 5 | 1 << 4, 0);
    end
  join
  measured($sformatf("lossy class on port %0d: %.2f Gb/s alone, %.2f Gb/s beside two paused lossless classes (target the same)",
                     PORT, alone, beside));
  if (beside < 0.98 * alone) tb_error($sformatf("lossy class fell from %.2f to %.2f Gb/s", alone, beside));
endtask

// A reset in mid-pause, then a pause frame and an APB access in the first
// cycle after it
task automatic test_pfc_reset();
  localparam int OLD_PORT = 7;
  localparam int OLD_CLASS = 4;
  localparam int NEW_PORT = 9;
  localparam int NEW_CLASS = 3;
  localparam int QUANTA = 10000;
  longint frame_cycle;
  longint waited;
  longint sent_cycle;

  enable_ports(1 << OLD_PORT);
  port_pfc_write(OLD_PORT, 25000);
  create_queue(120, OLD_PORT, OLD_CLASS);
  cmd_collect(0);
  pfc_send(OLD_PORT, 1 << OLD_CLASS, 65535);
  repeat (20) offer(make_packet(120, 0, OLD_CLASS, 300, FAULT_NONE));
  wait_ingress_idle();
  wait_cycles(300);
  if (first_beats[OLD_PORT][OLD_CLASS] != 0) tb_error("the paused class sent before the reset");

  // The frame waits in the source through the reset and goes out with the
  // first cycle after it
  phase = "reset in mid-pause";
  reset_request = 6;
  pfc_send(NEW_PORT, 1 << NEW_CLASS, QUANTA);
  @(reset_released);
  frame_cycle = reset_end_cycle + 1;
  note_counter_base();
  cmd_outstanding = 0;
  cmd_arg0_value = 0;
  cmd_arg1_value = 0;
  for (int qid = 0; qid < MAX_QUEUES; qid++) begin
    queue_port[qid] = -1;
    queue_class[qid] = -1;
  end
  reg_write(REG_CTRL, 1);
  if (psel_after_reset !== 1'b1) tb_error("the first APB transfer did not start in the first cycle after reset");
  if (pfc_last_frame[NEW_PORT] != frame_cycle) tb_error("the pause frame was not sent in the first cycle after reset");

  phase = "after reset";
  wait_init_done();
  enable_ports(1 << OLD_PORT | 1 << NEW_PORT);
  create_queue(120, OLD_PORT, OLD_CLASS);
  create_queue(121, NEW_PORT, NEW_CLASS);
  cmd_collect(0);
  for (int port = 0; port < NUM_PORTS; port++)
    for (int cls = 0; cls < NUM_CLASSES; cls++) first_beats[port][cls] = 0;
  sent_cycle = cycle;
  repeat (20) begin
    offer(make_packet(120, 0, OLD_CLASS, 300, FAULT_NONE));
    offer(make_packet(121, 1, NEW_CLASS, 300, FAULT_NONE));
  end
  waited = 0;
  while (first_beats[OLD_PORT][OLD_CLASS] < 20 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (first_beats[OLD_PORT][OLD_CLASS] < 20) tb_error("a pause from before the reset still holds its class");
  while (first_beats[NEW_PORT][NEW_CLASS] == 0 && waited < 40000) begin
    @(posedge clk);
    waited++;
  end
  measured($sformatf("reset in a pause of 65,535 quanta: 20 packets of that class started within %0d cycles of being offered; frame of %0d quanta in the first cycle after reset: first start %0d cycles after it (pause %0d cycles)",
                     first_beat_cycle[OLD_PORT][OLD_CLASS] - sent_cycle,
                     QUANTA, first_beat_cycle[NEW_PORT][NEW_CLASS] - frame_cycle,
                     gm_pfc_pause_cycles(100000, QUANTA)));
  if (PFC_EN && first_beat_cycle[NEW_PORT][NEW_CLASS] - frame_cycle < gm_pfc_pause_cycles(100000, QUANTA))
    tb_error("the frame of the first cycle after reset did not pause its class");
endtask
