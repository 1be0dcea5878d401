// Shaping tests, and the selection of the flow-control and shaping tests

localparam int SHAPER_QUEUE = 0;
localparam int SHAPER_CIR = 1;
localparam int SHAPER_EIR = 2;
localparam int SHAPER_PORT = 3;
localparam int CHARGE_OVERHEAD = 20;
localparam int MAX_DEPARTURES = 20000;

function automatic int reg_port_level(int port);
  return 'h1C80 + 4 * port;
endfunction

// Departures of up to four streams (a port, or one class of a port) at the
// egress, with the bytes each charges
longint stream_cycles[4][MAX_DEPARTURES];
int stream_charges[4][MAX_DEPARTURES];
int stream_count[4];
int stream_port[4] = '{-1, -1, -1, -1};
int stream_class[4];

function automatic void record_stream(int index, int port, int cls);
  stream_count[index] = 0;
  stream_port[index] = port;
  stream_class[index] = cls;
endfunction

function automatic void record_departure(int port, int cls, int length);
  for (int index = 0; index < 4; index++)
    if (stream_port[index] == port && (stream_class[index] < 0 || stream_class[index] == cls)
        && stream_count[index] < MAX_DEPARTURES) begin
      stream_cycles[index][stream_count[index]] = cycle;
      stream_charges[index][stream_count[index]] = length + CHARGE_OVERHEAD;
      stream_count[index]++;
    end
endfunction

// Long-run rate of a stream whose bucket keeps it closed, between departures
// that follow a gap, as such a departure comes within 24 cycles of the
// bucket opening at a level of zero. Returns bits per second, or 0.
function automatic real reopened_rate(int index, longint from_cycle, int gap, output int bursts,
                                      output int longest_burst);
  longint first = -1;
  longint last = -1;
  longint bytes = 0;
  longint pending = 0;
  int run = 0;
  bursts = 0;
  longest_burst = 0;
  for (int k = 1; k < stream_count[index]; k++) begin
    longint at = stream_cycles[index][k];
    bit reopened = at - stream_cycles[index][k-1] >= gap;
    if (reopened) begin
      if (run > longest_burst) longest_burst = run;
      run = 0;
    end
    run++;
    if (at < from_cycle) continue;
    if (reopened) begin
      bursts++;
      if (first < 0) begin
        first = at;
        pending = 0;
      end else begin
        last = at;
        bytes = pending;
      end
    end
    if (first >= 0) pending += stream_charges[index][k];
  end
  if (first < 0 || last <= first) return 0.0;
  return 8.0 * bytes * CLOCK_HZ / (last - first);
endfunction

// A lone shaped queue on each of seven ports at 1 Mb/s to 100 Gb/s, each
// kept backlogged, against the model's ideal departure times
task automatic test_shape_rates();
  real rates[7] = '{1.0e6, 10.0e6, 100.0e6, 1.0e9, 10.0e9, 25.0e9, 100.0e9};
  longint codes[7];
  int highest[7];
  int window = 850000;
  bit mixed;
  longint start;
  int jitter = 4;

  void'($value$plusargs("window=%d", window));
  void'($value$plusargs("jitter=%d", jitter));
  mixed = $test$plusargs("mixed");
  shape_tolerance = 8 + jitter;
  enable_ports(16'h007F);
  for (int index = 0; index < 7; index++) begin
    real bytes_per_cycle = rates[index] / 8.0 / CLOCK_HZ;
    codes[index] = gm_shape_rate_code(rates[index]);
    // Mixed lengths are kept short enough at the low rates for a few
    // departures in the window
    highest[index] = 64;
    if (mixed) begin
      highest[index] = int'(bytes_per_cycle * window / 4.0) - CHARGE_OVERHEAD;
      if (highest[index] > 1500) highest[index] = 1500;
      if (highest[index] < 100) highest[index] = 100;
    end
    create_queue(130 + index, index, 0);
    set_shaper(SHAPER_QUEUE, 130 + index, 0, 0, codes[index], 64 + CHARGE_OVERHEAD);
  end
  cmd_collect(0);
  for (int index = 0; index < 7; index++)
    gm_shape_track(130 + index, codes[index], 64 + CHARGE_OVERHEAD, CHARGE_OVERHEAD,
                   longint'(64 + CHARGE_OVERHEAD) << 24);

  start = cycle;
  fork
    keep_backlogged(130, 0, 0, 64, highest[0], 4);
    keep_backlogged(131, 1, 0, 64, highest[1], 4);
    keep_backlogged(132, 2, 0, 64, highest[2], 4);
    keep_backlogged(133, 3, 0, 64, highest[3], 4);
    keep_backlogged(134, 4, 0, 64, highest[4], 8);
    keep_backlogged(135, 5, 0, 64, highest[5], 8);
    keep_backlogged(136, 6, 0, 64, highest[6], 8);
    begin
      phase = "lone shaped queues";
      wait_cycles(window);
      stop_traffic = 1'b1;
    end
  join

  for (int index = 0; index < 7; index++) begin
    real measured_bps = gm_shape_measured_bps(130 + index);
    real error = measured_bps / rates[index] - 1.0;
    measured($sformatf("queue shaped to %.0f Mb/s, %0s packets, %0d cycles: %.4f Mb/s over %0d held-back departures, error %.4f %% (target 0.05 %%), departures %0d to %0d cycles from the ideal (target 8 plus %0d of egress variation)",
                       rates[index] / 1.0e6, mixed ? "mixed" : "64-byte", window, measured_bps / 1.0e6,
                       gm_shape_bound_departures(130 + index), 100.0 * error, gm_shape_worst(130 + index, 0),
                       gm_shape_worst(130 + index, 1), jitter));
    if (gm_shape_bound_departures(130 + index) < 2)
      tb_error($sformatf("queue %0d had %0d held-back departures, too few to measure", 130 + index,
                         gm_shape_bound_departures(130 + index)));
    else if (error > 0.0005 || error < -0.0005)
      tb_error($sformatf("queue %0d at %.4f Mb/s against %.4f Mb/s", 130 + index, measured_bps / 1.0e6, rates[index] / 1.0e6));
  end
endtask

// Port shapers at 25 and 50 Gb/s on congested ports with two classes each,
// next to unshaped ports, from 1,518-byte packets so that every departure
// after a gap opens the bucket again
task automatic test_shape_port();
  real rates[2] = '{25.0e9, 50.0e9};
  int ports[2] = '{10, 11};
  int window = 300000;
  int bursts;
  int longest;

  void'($value$plusargs("window=%d", window));
  enable_ports(16'h3C00);
  for (int index = 0; index < 2; index++) begin
    create_queue(140 + 2 * index, ports[index], 0);
    create_queue(141 + 2 * index, ports[index], 3);
    set_shaper(SHAPER_PORT, 0, ports[index], 0, gm_shape_rate_code(rates[index]), 1538);
    record_stream(index, ports[index], -1);
  end
  create_queue(146, 12, 2);
  create_queue(147, 13, 5);
  set_ready(12, READY_DUTY, 300);
  set_ready(13, READY_DUTY, 300);
  cmd_collect(0);

  fork
    keep_backlogged(140, 0, 0, 1518, 1518, 48);
    keep_backlogged(141, 1, 3, 1518, 1518, 48);
    keep_backlogged(142, 2, 0, 1518, 1518, 48);
    keep_backlogged(143, 3, 3, 1518, 1518, 48);
    keep_backlogged(146, 4, 2, 64, 1500, 48);
    keep_backlogged(147, 5, 5, 64, 1500, 48);
    begin
      phase = "port shapers";
      wait_cycles(window);
      stop_traffic = 1'b1;
    end
  join

  for (int index = 0; index < 2; index++) begin
    real rate = reopened_rate(index, 2000, 48, bursts, longest);
    real error = rate / rates[index] - 1.0;
    measured($sformatf("port %0d shaped to %.0f Gb/s: %.4f Gb/s over %0d openings, error %.4f %% (target 0.05 %%), at most %0d packets per opening (bound 24 plus one)",
                       ports[index], rates[index] / 1.0e9, rate / 1.0e9, bursts, 100.0 * error, longest));
    if (bursts < 10 || error > 0.0005 || error < -0.0005)
      tb_error($sformatf("port %0d sent %.4f Gb/s against %.0f", ports[index], rate / 1.0e9, rates[index] / 1.0e9));
    if (longest > 25) tb_error($sformatf("port %0d sent %0d packets per opening", ports[index], longest));
  end
  measured($sformatf("unshaped ports 12 and 13 sent %0d and %0d packets", port_packets[12], port_packets[13]));
endtask

// A weighted class within its committed rate goes ahead of a strict class,
// and an excess rate caps a class, on congested ports
task automatic test_shape_classes();
  localparam int CIR_PORT = 14;
  localparam int EIR_PORT = 15;
  int window = 300000;
  int bursts;
  int longest;
  real cir_rate;
  real eir_rate;
  real cir_error;
  real eir_error;

  void'($value$plusargs("window=%d", window));
  reg_write(reg_node_cfg(CIR_PORT, 7), NODE_CFG_STRICT | MTU_BYTES);
  enable_ports(1 << CIR_PORT | 1 << EIR_PORT);
  create_queue(150, CIR_PORT, 7);
  create_queue(151, CIR_PORT, 2);
  set_shaper(SHAPER_CIR, 0, CIR_PORT, 2, gm_shape_rate_code(10.0e9), 1538);
  create_queue(152, EIR_PORT, 4);
  create_queue(153, EIR_PORT, 3);
  set_shaper(SHAPER_EIR, 0, EIR_PORT, 4, gm_shape_rate_code(5.0e9), 1538);
  set_ready(CIR_PORT, READY_DUTY, 115);
  set_ready(EIR_PORT, READY_DUTY, 115);
  record_stream(2, CIR_PORT, 2);
  record_stream(3, EIR_PORT, 4);
  cmd_collect(0);

  fork
    keep_backlogged(150, 0, 7, 1518, 1518, 64);
    keep_backlogged(151, 1, 2, 1518, 1518, 64);
    keep_backlogged(152, 2, 4, 1518, 1518, 64);
    keep_backlogged(153, 3, 3, 1518, 1518, 64);
    begin
      phase = "class shapers";
      wait_cycles(window);
      stop_traffic = 1'b1;
    end
  join

  cir_rate = reopened_rate(2, 2000, 48, bursts, longest);
  cir_error = cir_rate / 10.0e9 - 1.0;
  measured($sformatf("weighted class 2 with a committed rate of 10 Gb/s beside strict class 7 on a port of about 50 Gb/s: %.4f Gb/s, error %.4f %% (target 0.05 %%), class 7 %.2f Gb/s, at most %0d packets per opening (bound 12 plus one)",
                     cir_rate / 1.0e9, 100.0 * cir_error, gbps(class_bytes[CIR_PORT][7], cycle), longest));
  if (bursts < 10 || cir_error > 0.0005 || cir_error < -0.0005) tb_error("the committed rate of class 2 was not held");
  if (longest > 13) tb_error($sformatf("class 2 sent %0d packets per opening", longest));
  eir_rate = reopened_rate(3, 2000, 48, bursts, longest);
  eir_error = eir_rate / 5.0e9 - 1.0;
  measured($sformatf("class 4 with an excess rate of 5 Gb/s beside unshaped class 3: %.4f Gb/s, error %.4f %% (target 0.05 %%), at most %0d packets per opening (bound 12 plus one)",
                     eir_rate / 1.0e9, 100.0 * eir_error, longest));
  if (bursts < 10 || eir_error > 0.0005 || eir_error < -0.0005) tb_error("the excess rate of class 4 was not held");
  if (longest > 13) tb_error($sformatf("class 4 sent %0d packets per opening", longest));
endtask

// A port bucket of 1 Mb/s, idle for several wraps of the cycle counter in the
// build with a narrow TIME_W, read back partly refilled and then full
task automatic test_shape_idle();
  localparam int PORT = 3;
  localparam int BURST = 200;
  localparam int RATE = 4934;
  int idle = 262144;
  int level;
  longint departure;
  longint read_start;
  longint expected_low;
  longint expected_high;
  longint gap;
  longint wait_cycles_ideal;
  int burst_count;

  void'($value$plusargs("idle=%d", idle));
  enable_ports(1 << PORT);
  create_queue(160, PORT, 1);
  set_shaper(SHAPER_PORT, 0, PORT, 0, RATE, BURST);
  cmd_collect(0);
  reg_read(reg_port_level(PORT), level);
  if (level != BURST) tb_error($sformatf("PORT_LEVEL reads %0d after SET_SHAPER, expected the burst %0d", level, BURST));

  // One 64-byte packet takes 84 bytes, then the bucket idles
  phase = "idle bucket";
  offer(make_packet(160, 0, 1, 64, FAULT_NONE));
  while (first_beats[PORT][1] == 0) @(posedge clk);
  departure = first_beat_cycle[PORT][1];
  wait_cycles(idle);
  read_start = cycle;
  reg_read(reg_port_level(PORT), level);

  // The decision came up to 60 cycles before the first beat, and the level is
  // sampled somewhere in the access phase
  expected_low = (longint'(BURST - 84) * (1 << 24) + longint'(RATE) * (read_start - departure)) >>> 24;
  expected_high = (longint'(BURST - 84) * (1 << 24) + longint'(RATE) * (cycle - departure + 60)) >>> 24;
  if (expected_low > BURST) expected_low = BURST;
  if (expected_high > BURST) expected_high = BURST;
  measured($sformatf("1 Mb/s port bucket after %0d idle cycles: level %0d bytes, expected %0d to %0d (%0d wraps of the cycle counter)",
                     idle, level, expected_low, expected_high, idle >> TIME_W));
  if (level < expected_low || level > expected_high) tb_error($sformatf("PORT_LEVEL %0d after the idle time", level));

  wait_cycles(2 * idle);
  reg_read(reg_port_level(PORT), level);
  measured($sformatf("after %0d more idle cycles: level %0d bytes, expected the burst %0d", 2 * idle, level, BURST));
  if (level != BURST) tb_error($sformatf("PORT_LEVEL %0d, expected the burst", level));

  // From the full bucket three packets go at once and take it below zero,
  // and the port may take a few more in the 24 cycles its charges need.
  // The first departure after a gap then waits for the refill, counted from
  // the first charge, since the bucket is below its burst from then on.
  phase = "refill after the idle time";
  record_stream(0, PORT, 1);
  repeat (8) offer(make_packet(160, 0, 1, 64, FAULT_NONE));
  burst_count = 0;
  while (stream_count[0] < 8 && burst_count == 0) begin
    @(posedge clk);
    for (int index = 1; index < stream_count[0]; index++)
      if (burst_count == 0 && stream_cycles[0][index] - stream_cycles[0][index-1] >= 48) burst_count = index;
  end
  if (burst_count == 0) begin
    tb_error($sformatf("all 8 packets left at once from a bucket of %0d bytes", BURST));
  end else begin
    gap = stream_cycles[0][burst_count] - stream_cycles[0][0];
    wait_cycles_ideal = gm_shape_wait(longint'(BURST - 84 * burst_count) * (1 << 24), RATE);
    measured($sformatf("%0d packets left at once (3 from the burst), the next %0d cycles after the first, ideal %0d (target never early, at most 24 late)",
                       burst_count, gap, wait_cycles_ideal));
    if (burst_count < 3 || gap < wait_cycles_ideal - 8 || gap > wait_cycles_ideal + 24 + 8)
      tb_error($sformatf("%0d packets at once, the next %0d cycles after the first, ideal %0d", burst_count, gap,
                         wait_cycles_ideal));
  end
endtask

// Three queues of one class on a congested port, one of them shaped to a
// rate it never reaches, under the fairness check
task automatic test_shape_fair();
  localparam int PORT = 2;
  int queues[3] = '{60, 61, 62};
  int quanta[3] = '{1500, 1500, 3000};
  int window = 60000;
  int turn = 0;

  void'($value$plusargs("window=%d", window));
  set_ready(PORT, READY_DUTY, 250);
  enable_ports(1 << PORT);
  for (int index = 0; index < 3; index++) create_queue(queues[index], PORT, 3, quanta[index]);
  set_shaper(SHAPER_QUEUE, queues[0], 0, 0, gm_shape_rate_code(100.0e9), MTU_BYTES + CHARGE_OVERHEAD);
  cmd_collect(0);

  fork
    begin
      while (!stop_traffic) begin
        int index = turn;
        turn = (turn + 1) % 3;
        if (gm_queue_cells(queues[index]) < 96 && send_queue.size() < 2)
          offer(make_packet(queues[index], 1, 3, index == 0 ? 64 : random_range(RNG_TEST, 64, 1500), FAULT_NONE));
        else
          @(posedge clk);
      end
    end
    begin
      while (port_packets[PORT] < 200) @(posedge clk);
      gm_fair_begin(cycle);
      for (int index = 0; index < 3; index++) gm_fair_add(queues[index]);
      wait_cycles(window);
      void'(gm_fair_check(cycle));
      stop_traffic = 1'b1;
    end
  join
  measured($sformatf("%0d cycles on port %0d at 25 %% ready: queue shaped to 100 Gb/s with 64-byte packets beside two unshaped queues, served %.2f, %.2f and %.2f quanta",
                     window, PORT, real'(queue_bytes[60]) / quanta[0], real'(queue_bytes[61]) / quanta[1],
                     real'(queue_bytes[62]) / quanta[2]));
endtask

// SET_SHAPER checks in their order, the settings read back in the shaper
// window, and transfers the window refuses
task automatic test_shape_commands();
  int node = 8 * 5 + 6;
  int data;
  bit slverr;

  enable_ports(16'h0008);
  set_shaper(SHAPER_QUEUE, NUM_QUEUES, 0, 0, 5000, 100);
  set_shaper(SHAPER_CIR, 0, 16, 0, 5000, 100);
  set_shaper(SHAPER_EIR, 0, 3, 8, 5000, 100);
  set_shaper(SHAPER_PORT, 0, 3, 9, 4095, 100);
  set_shaper(SHAPER_PORT, 0, 3, 0, 4096, 0);
  set_shaper(SHAPER_PORT, 0, 3, 0, 4095, 0, 1'b0);
  set_shaper(SHAPER_CIR, NUM_QUEUES + 5, 5, 6, 123456, 777);
  set_shaper(SHAPER_EIR, 0, 5, 6, 4096, 'hFFFFFF);
  set_shaper(SHAPER_QUEUE, 17, 16, 8, 30000, 5000);
  set_shaper(SHAPER_PORT, 0, 15, 0, (1 << 30) - 1, 1);
  cmd_collect(0);
  if (cmd_failures != 5) tb_error($sformatf("%0d set-shaper commands failed, expected 5", cmd_failures));

  reg_expect('h1000 + 4 * node, 123456 | 1 << 31, "CIR_RATE");
  reg_expect('h1200 + 4 * node, 777, "CIR_BURST");
  reg_expect('h1400 + 4 * node, 777, "CIR_LEVEL of a full bucket");
  reg_expect('h1600 + 4 * node, 4096 | 1 << 31, "EIR_RATE");
  reg_expect('h1800 + 4 * node, 'hFFFFFF, "EIR_BURST");
  reg_expect('h1A00 + 4 * node, 'hFFFFFF, "EIR_LEVEL of a full bucket");
  reg_expect('h1C00 + 4 * 15, (1 << 30) - 1 | 1 << 31, "PORT_RATE");
  reg_expect('h1C40 + 4 * 15, 1, "PORT_BURST");
  reg_expect(reg_port_level(15), 1, "PORT_LEVEL of a full bucket");
  reg_expect(reg_port_level(3), 0, "PORT_LEVEL of an unshaped bucket");
  reg_expect('h1400 + 4 * 7, 0, "CIR_LEVEL after reset");

  apb_transfer(1'b1, 'h1000 + 4 * node, 1, 4'hF, data, slverr);
  if (!slverr) tb_error("a write to the shaper window completed without o_pslverr");
  reg_expect('h1000 + 4 * node, 123456 | 1 << 31, "CIR_RATE after a refused write");
  apb_transfer(1'b0, 'h1CC0, 0, 4'h0, data, slverr);
  if (!slverr) tb_error("a read of an unlisted shaper address completed without o_pslverr");
  measured($sformatf("%0d set-shaper commands, %0d failed as the checks order, settings read back", cmd_completions, cmd_failures));
endtask

task automatic run_flow_shaping_test(string name);
  if (name.substr(0, 5) == "shape_") gm_shape_built(1);
  case (name)
    "pfc_stop": test_pfc_stop();
    "pfc_resume": test_pfc_resume();
    "pfc_lossless": test_pfc_lossless();
    "pfc_unstarted": test_pfc_unstarted();
    "pfc_lossy": test_pfc_lossy();
    "pfc_reset": test_pfc_reset();
    "shape_rates": test_shape_rates();
    "shape_port": test_shape_port();
    "shape_classes": test_shape_classes();
    "shape_idle": test_shape_idle();
    "shape_fair": test_shape_fair();
    "shape_commands": test_shape_commands();
    default: fail($sformatf("unknown test %s", name));
  endcase
  gm_pfc_report();
endtask
