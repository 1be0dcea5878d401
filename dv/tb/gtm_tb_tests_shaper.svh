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

// Long-run rate of a stream on a congested port, where a departure can come
// long after its bucket opened, as the slope of its charged bytes over the
// cycles of its departures by least squares. The level at each departure is
// bounded, so it adds noise around the slope and no drift. Bits per second.
function automatic real fitted_rate(int index, longint from_cycle);
  real count = 0.0;
  real mean_cycle = 0.0;
  real mean_bytes = 0.0;
  real covariance = 0.0;
  real variance = 0.0;
  longint bytes = 0;
  longint origin = -1;
  for (int pass = 0; pass < 2; pass++) begin
    bytes = 0;
    for (int k = 0; k < stream_count[index]; k++) begin
      real x;
      real y;
      if (stream_cycles[index][k] < from_cycle) continue;
      if (origin < 0) origin = stream_cycles[index][k];
      x = real'(stream_cycles[index][k] - origin);
      y = real'(bytes);
      if (pass == 0) begin
        count += 1.0;
        mean_cycle += x;
        mean_bytes += y;
      end else begin
        covariance += (x - mean_cycle) * (y - mean_bytes);
        variance += (x - mean_cycle) * (x - mean_cycle);
      end
      bytes += stream_charges[index][k];
    end
    if (pass == 0 && count > 0.0) begin
      mean_cycle /= count;
      mean_bytes /= count;
    end
  end
  if (count < 3.0 || variance <= 0.0) return 0.0;
  return 8.0 * CLOCK_HZ * covariance / variance;
endfunction

// A lone shaped queue on each of seven ports at 1 Mb/s to 100 Gb/s, each
// kept backlogged, against the model's ideal departure times
task automatic test_shape_rates();
  real rates[7] = '{1.0e6, 10.0e6, 100.0e6, 1.0e9, 10.0e9, 25.0e9, 100.0e9};
  int depth[7] = '{4, 4, 4, 8, 16, 32, 32};
  longint codes[7];
  int highest[7];
  int window = 850000;
  int variation = 4;
  int first = 0;
  bit mixed;

  // +first=N leaves out the N lowest rates, for a window too short for them
  void'($value$plusargs("window=%d", window));
  void'($value$plusargs("first=%d", first));
  void'($value$plusargs("variation=%d", variation));
  mixed = $test$plusargs("mixed");
  enable_ports(16'h007F);
  for (int index = first; index < 7; index++) begin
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
  for (int index = first; index < 7; index++)
    gm_shape_track(130 + index, codes[index], 64 + CHARGE_OVERHEAD, CHARGE_OVERHEAD,
                   longint'(64 + CHARGE_OVERHEAD) << 24, variation);

  fork
    if (first <= 0) keep_backlogged(130, 0, 0, 64, highest[0], depth[0]);
    if (first <= 1) keep_backlogged(131, 1, 0, 64, highest[1], depth[1]);
    if (first <= 2) keep_backlogged(132, 2, 0, 64, highest[2], depth[2]);
    if (first <= 3) keep_backlogged(133, 3, 0, 64, highest[3], depth[3]);
    if (first <= 4) keep_backlogged(134, 4, 0, 64, highest[4], depth[4]);
    if (first <= 5) keep_backlogged(135, 5, 0, 64, highest[5], depth[5]);
    if (first <= 6) keep_backlogged(136, 6, 0, 64, highest[6], depth[6]);
    begin
      phase = "lone shaped queues";
      wait_cycles(window);
      stop_traffic = 1'b1;
    end
  join

  for (int index = first; index < 7; index++) begin
    int qid = 130 + index;
    real measured_bps = gm_shape_measured_bps(qid);
    real error = measured_bps / rates[index] - 1.0;
    gm_shape_untrack(qid);
    measured($sformatf("queue shaped to %.0f Mb/s, %0s packets, %0d cycles: %.4f Mb/s over %0d held-back departures, error %.4f %% (target 0.05 %%), departures %0d to %0d cycles from the ideal (target 8 late, plus %0d either way for the egress)",
                       rates[index] / 1.0e6, mixed ? $sformatf("64- to %0d-byte", highest[index]) : "64-byte", window,
                       measured_bps / 1.0e6, gm_shape_bound_departures(qid), 100.0 * error, gm_shape_worst(qid, 0),
                       gm_shape_worst(qid, 1), variation));
    if (gm_shape_bound_departures(qid) < 2)
      tb_error($sformatf("queue %0d had %0d held-back departures, too few to measure", qid,
                         gm_shape_bound_departures(qid)));
    else if (error > 0.0005 || error < -0.0005)
      tb_error($sformatf("queue %0d at %.4f Mb/s against %.4f Mb/s", qid, measured_bps / 1.0e6, rates[index] / 1.0e6));
  end

  // The low rates would hold the drain for a wait of the bucket per packet
  for (int index = first; index < 7; index++) set_shaper(SHAPER_QUEUE, 130 + index, 0, 0, 0, 0, 1'b0);
  cmd_collect(0);
endtask

// Keeps every listed queue at a depth of at least the given cells, offering
// one packet per cycle at most and looking at up to 32 queues per cycle
task automatic feed_queues(int queues[$], int length_min, int length_max, int cells);
  int next = 0;
  while (!stop_traffic) begin
    if (send_queue.size() < 2)
      for (int tries = 0; tries < 32; tries++) begin
        int qid = queues[next];
        next = (next + 1) % queues.size();
        if (gm_queue_cells(qid) < cells) begin
          offer(make_packet(qid, qid % NUM_PORTS, 0, random_range(RNG_TEST, length_min, length_max), FAULT_NONE));
          break;
        end
      end
    @(posedge clk);
  end
endtask

// Rates of metered queues between their first and last departures in the
// window, against the rate their code stands for
task automatic check_metered(int queues[$], longint code, output real lowest, output real highest,
                             output int outside);
  real target = gm_shape_rate_bps(code);
  lowest = 1.0e12;
  highest = 0.0;
  outside = 0;
  foreach (queues[index]) begin
    int qid = queues[index];
    real error = gm_shape_measured_bps(qid) / target - 1.0;
    gm_shape_untrack(qid);
    if (gm_shape_bound_departures(qid) < 2 || error > 0.0005 || error < -0.0005) begin
      if (outside < 5)
        tb_error($sformatf("queue %0d shaped to %.4f Mb/s sent %.4f Mb/s over %0d departures", qid, target / 1.0e6,
                           gm_shape_measured_bps(qid) / 1.0e6, gm_shape_bound_departures(qid)));
      outside++;
    end
    if (gm_shape_measured_bps(qid) < lowest) lowest = gm_shape_measured_bps(qid);
    if (gm_shape_measured_bps(qid) > highest) highest = gm_shape_measured_bps(qid);
  end
endtask

// A 1 Mb/s queue whose packets arrive only after the one before has left,
// while its bucket is closed, and a 1 Mb/s bucket after an idle time of five
// wraps of a 16-bit cycle counter, both against their ideal times
task automatic test_shape_sparse();
  localparam int SPARSE = 170;
  localparam int IDLE = 171;
  localparam int IDLE_BURST = 169;
  longint code = gm_shape_rate_code(1.0e6);
  int idle = 330000;
  int variation = 4;
  longint burst_start;
  longint fourth;

  void'($value$plusargs("idle=%d", idle));
  enable_ports(16'h0030);
  create_queue(SPARSE, 4, 1);
  create_queue(IDLE, 5, 1);
  set_shaper(SHAPER_QUEUE, SPARSE, 0, 0, code, 64 + CHARGE_OVERHEAD);
  set_shaper(SHAPER_QUEUE, IDLE, 0, 0, code, IDLE_BURST);
  cmd_collect(0);
  gm_shape_track(SPARSE, code, 64 + CHARGE_OVERHEAD, CHARGE_OVERHEAD, longint'(64 + CHARGE_OVERHEAD) << 24, variation);
  gm_shape_track(IDLE, code, IDLE_BURST, CHARGE_OVERHEAD, longint'(IDLE_BURST) << 24, variation);

  fork
    begin
      // Two packets empty the bucket, then each packet comes while the
      // queue is empty and its bucket closed
      phase = "sparse arrivals";
      repeat (2) offer(make_packet(SPARSE, 4, 1, 64, FAULT_NONE));
      while (gm_shape_departures(SPARSE) < 2) @(posedge clk);
      for (int packet = 2; packet < 4; packet++) begin
        wait_cycles(random_range(RNG_TEST, 1000, 150000));
        offer(make_packet(SPARSE, 4, 1, 64, FAULT_NONE));
        while (gm_shape_departures(SPARSE) <= packet) @(posedge clk);
      end
    end
    begin
      // 169, 85 and 1 bytes let three go at once, and the fourth waits for
      // 83 bytes of refill, which tells a level off by 0.003 bytes
      offer(make_packet(IDLE, 5, 1, 64, FAULT_NONE));
      while (gm_shape_departures(IDLE) < 1) @(posedge clk);
      wait_cycles(idle);
      gm_shape_track(IDLE, code, IDLE_BURST, CHARGE_OVERHEAD, longint'(IDLE_BURST) << 24, variation);
      repeat (4) offer(make_packet(IDLE, 5, 1, 64, FAULT_NONE));
      while (gm_shape_departures(IDLE) < 1) @(posedge clk);
      burst_start = cycle;
      while (gm_shape_departures(IDLE) < 4) @(posedge clk);
      fourth = cycle - burst_start;
    end
  join

  measured($sformatf("1 Mb/s queue with 2 packets sent while it was empty and its bucket closed: departures %0d to %0d cycles from the ideal (target 8 late, plus %0d either way for the egress)",
                     gm_shape_worst(SPARSE, 0), gm_shape_worst(SPARSE, 1), variation));
  measured($sformatf("1 Mb/s bucket of %0d bytes after %0d idle cycles (%0d wraps of a %0d-bit counter): the fourth packet %0d cycles after the first (ideal 282228), departures %0d to %0d cycles from the ideal",
                     IDLE_BURST, idle, longint'(idle) >> TIME_W, TIME_W, fourth, gm_shape_worst(IDLE, 0), gm_shape_worst(IDLE, 1)));
  if (gm_shape_departures(SPARSE) != 4) tb_error($sformatf("queue %0d sent %0d packets", SPARSE, gm_shape_departures(SPARSE)));
  gm_shape_untrack(SPARSE);
  gm_shape_untrack(IDLE);
endtask

// A hot queue crossing zero tokens: rounds of 40 packets sent back to back
// from a full bucket of 1,000 bytes, at 10, 50 and 100 Gb/s. No departure
// may go beyond the bucket, and the last of a round comes when the refill
// has paid for the rest.
task automatic test_shape_hot();
  localparam int COUNT = 40;
  localparam int BURST = 1000;
  real rates[3] = '{10.0e9, 50.0e9, 100.0e9};
  int rounds = 30;
  int variation = 4;

  void'($value$plusargs("rounds=%d", rounds));
  enable_ports(16'h0700);
  for (int index = 0; index < 3; index++) begin
    create_queue(180 + index, 8 + index, 2);
    set_shaper(SHAPER_QUEUE, 180 + index, 0, 0, gm_shape_rate_code(rates[index]), BURST);
  end
  cmd_collect(0);

  for (int index = 0; index < 3; index++) begin
    int qid = 180 + index;
    longint code = gm_shape_rate_code(rates[index]);
    longint refill = gm_shape_wait(-(longint'(BURST + MTU_BYTES) << 24), code);
    longint earliest = 1 << 30;
    longint latest = -(1 << 30);
    int over = 0;

    phase = $sformatf("hot queue at %.0f Gb/s", rates[index] / 1.0e9);
    for (int round = 0; round < rounds; round++) begin
      longint ideal;
      longint offset;
      wait_cycles(refill + random_range(RNG_TEST, 0, 200));
      gm_shape_meter(qid, code, BURST, CHARGE_OVERHEAD, variation);
      for (int packet = 0; packet < COUNT; packet++)
        offer(make_packet(qid, 8 + index, 2, round % 2 ? random_range(RNG_TEST, 64, 256) : 64, FAULT_NONE));
      while (gm_shape_departures(qid) < COUNT) @(posedge clk);
      ideal = gm_shape_wait((longint'(BURST) - gm_shape_window_bytes(qid)) << 24, code);
      offset = gm_shape_span(qid) - ideal;
      if (offset < earliest) earliest = offset;
      if (offset > latest) latest = offset;
      over += gm_shape_over_service(qid);
      if (offset < -variation || offset > 8 + variation)
        tb_error($sformatf("queue %0d round %0d: last packet %0d cycles after the first, ideal %0d", qid, round,
                           gm_shape_span(qid), ideal));
    end
    gm_shape_untrack(qid);
    measured($sformatf("hot queue at %.0f Gb/s, %0d rounds of %0d packets from a full bucket of %0d bytes: %0d departures beyond the bucket, last packet of a round %0d to %0d cycles from the ideal (target 8 late, plus %0d either way for the egress)",
                       rates[index] / 1.0e9, rounds, COUNT, BURST, over, earliest, latest, variation));
  end
endtask

// 512 queues shaped to 0.19 Gb/s in one class of a port shaped to 100 Gb/s,
// with 64-byte packets. The cold bucket of every decision must not hold the
// class up, so the port carries what the queues' rates add up to.
task automatic test_shape_many();
  localparam int PORT = 7;
  int count = 512;
  int warmup = 20000;
  int window = 300000;
  int variation = 64;
  longint code = gm_shape_rate_code(0.19e9);
  int queues[$];
  longint start_packets;
  real lowest;
  real highest;
  int outside;

  void'($value$plusargs("window=%d", window));
  enable_ports(1 << PORT);
  set_shaper(SHAPER_PORT, 0, PORT, 0, gm_shape_rate_code(100.0e9), 790);
  for (int qid = 0; qid < count; qid++) begin
    create_queue(qid, PORT, 0);
    set_shaper(SHAPER_QUEUE, qid, 0, 0, code, 64 + CHARGE_OVERHEAD);
    queues.push_back(qid);
  end
  cmd_collect(0);

  fork
    feed_queues(queues, 64, 64, 3);
    begin
      phase = "512 shaped queues on one port";
      wait_cycles(warmup);
      foreach (queues[index]) gm_shape_meter(queues[index], code, 64 + CHARGE_OVERHEAD, CHARGE_OVERHEAD, variation);
      start_packets = port_packets[PORT];
      wait_cycles(window);
      stop_traffic = 1'b1;
    end
  join

  check_metered(queues, code, lowest, highest, outside);
  measured($sformatf("%0d queues shaped to %.4f Gb/s with 64-byte packets on port %0d shaped to 100 Gb/s: %.2f Mpps over %0d cycles against %.2f Mpps for the queues' rates, queues from %.4f to %.4f Mb/s, %0d outside 0.05 %%",
                     count, gm_shape_rate_bps(code) / 1.0e9, PORT, (port_packets[PORT] - start_packets) * CLOCK_HZ / window / 1.0e6,
                     window, count * gm_shape_rate_bps(code) / (8.0 * (64 + CHARGE_OVERHEAD)) / 1.0e6, lowest / 1.0e6,
                     highest / 1.0e6, outside));
endtask

// 1,024 queues shaped to 0.19 Gb/s over 16 ports and four classes each,
// under class committed and excess rates and port shapers a little above
// their queues' sums, at about 290 M packets per second. Every queue must
// keep its rate.
task automatic test_shape_load();
  int count = 1024;
  int warmup = 20000;
  int window = 200000;
  int variation = 200;
  longint code = gm_shape_rate_code(0.19e9);
  int queues[$];
  longint start_packets;
  longint start_bytes[NUM_PORTS];
  real lowest;
  real highest;
  int outside;
  real port_lowest = 1.0e12;
  real port_highest = 0.0;

  void'($value$plusargs("window=%d", window));
  enable_ports(16'hFFFF);
  for (int port = 0; port < NUM_PORTS; port++) begin
    set_shaper(SHAPER_PORT, 0, port, 0, gm_shape_rate_code(12.5e9), 2000);
    set_shaper(SHAPER_CIR, 0, port, 0, gm_shape_rate_code(1.0e9), 2000);
    set_shaper(SHAPER_EIR, 0, port, 1, gm_shape_rate_code(3.5e9), 2000);
    set_shaper(SHAPER_CIR, 0, port, 2, gm_shape_rate_code(0.5e9), 2000);
    set_shaper(SHAPER_EIR, 0, port, 2, gm_shape_rate_code(3.5e9), 2000);
  end
  for (int qid = 0; qid < count; qid++) begin
    create_queue(qid, qid % NUM_PORTS, (qid / NUM_PORTS) % 4);
    set_shaper(SHAPER_QUEUE, qid, 0, 0, code, 64 + CHARGE_OVERHEAD);
    queues.push_back(qid);
  end
  cmd_collect(0);

  fork
    feed_queues(queues, 64, 64, 3);
    begin
      phase = "1,024 shaped queues at full load";
      wait_cycles(warmup);
      foreach (queues[index]) gm_shape_meter(queues[index], code, 64 + CHARGE_OVERHEAD, CHARGE_OVERHEAD, variation);
      start_packets = egress_packets;
      for (int port = 0; port < NUM_PORTS; port++) start_bytes[port] = port_packets[port];
      wait_cycles(window);
      stop_traffic = 1'b1;
    end
  join

  check_metered(queues, code, lowest, highest, outside);
  for (int port = 0; port < NUM_PORTS; port++) begin
    real rate = 8.0 * (64 + CHARGE_OVERHEAD) * (port_packets[port] - start_bytes[port]) * CLOCK_HZ / window;
    if (rate < port_lowest) port_lowest = rate;
    if (rate > port_highest) port_highest = rate;
  end
  measured($sformatf("%0d queues shaped to %.4f Gb/s under shaped classes and ports: %.2f Mpps over %0d cycles, queues from %.4f to %.4f Mb/s, %0d outside 0.05 %% (target 0.05 %%), ports %.3f to %.3f Gb/s charged against their 12.5 Gb/s",
                     count, gm_shape_rate_bps(code) / 1.0e9, (egress_packets - start_packets) * CLOCK_HZ / window / 1.0e6,
                     window, lowest / 1.0e6, highest / 1.0e6, outside, port_lowest / 1.0e9, port_highest / 1.0e9));
endtask

// A shaped queue moved between two nodes while it waits in the wheel, which
// must not move its departures off their ideal times
task automatic test_shape_move();
  localparam int QID = 190;
  int ports[2] = '{12, 13};
  int classes[2] = '{1, 4};
  int moves = 20;
  int variation = 4;
  longint code = gm_shape_rate_code(100.0e6);

  require_cmds();
  void'($value$plusargs("moves=%d", moves));
  enable_ports(16'h3000);
  create_queue(QID, ports[0], classes[0]);
  set_shaper(SHAPER_QUEUE, QID, 0, 0, code, 64 + CHARGE_OVERHEAD);
  cmd_collect(0);
  gm_shape_track(QID, code, 64 + CHARGE_OVERHEAD, CHARGE_OVERHEAD, longint'(64 + CHARGE_OVERHEAD) << 24, variation);

  fork
    keep_backlogged(QID, 6, 1, 64, 64, 4);
    begin
      // Each move lands within 1,500 cycles of a departure, well inside the
      // wait of 2,856 cycles in the wheel
      phase = "moves of a queue in the wheel";
      while (gm_shape_departures(QID) < 3) @(posedge clk);
      for (int move = 0; move < moves; move++) begin
        int seen = gm_shape_departures(QID);
        while (gm_shape_departures(QID) == seen) @(posedge clk);
        wait_cycles(random_range(RNG_TEST, 0, 1500));
        move_queue(QID, ports[(move + 1) % 2], classes[(move + 1) % 2]);
        cmd_collect(0);
      end
      wait_cycles(6000);
      stop_traffic = 1'b1;
    end
  join

  measured($sformatf("%0d moves of a queue shaped to 100 Mb/s while in the wheel: %0d departures, %0d to %0d cycles from the ideal (target 8 late, plus %0d either way for the egress)",
                     moves, gm_shape_departures(QID), gm_shape_worst(QID, 0), gm_shape_worst(QID, 1), variation));
  gm_shape_untrack(QID);
  set_shaper(SHAPER_QUEUE, QID, 0, 0, 0, 0, 1'b0);
  cmd_collect(0);
endtask

// Flushes of a shaped queue while it waits in the wheel. The queue must send
// again after each one, and the model counts every flushed packet and sees
// none of them leave.
task automatic test_shape_flush();
  localparam int QID = 191;
  localparam int PORT = 12;
  localparam int CLASS = 1;
  int flushes = 20;
  longint longest = 0;
  longint code = gm_shape_rate_code(100.0e6);

  require_cmds();
  void'($value$plusargs("flushes=%d", flushes));
  enable_ports(1 << PORT);
  create_queue(QID, PORT, CLASS);
  set_shaper(SHAPER_QUEUE, QID, 0, 0, code, 64 + CHARGE_OVERHEAD);
  cmd_collect(0);

  fork
    keep_backlogged(QID, 6, 1, 64, 64, 4);
    begin
      // Each flush lands within 1,500 cycles of a departure, inside the
      // wait of 2,856 cycles in the wheel
      phase = "flushes of a queue in the wheel";
      while (first_beats[PORT][CLASS] < 3) @(posedge clk);
      for (int flush = 0; flush < flushes; flush++) begin
        longint seen = first_beats[PORT][CLASS];
        longint flushed_at;
        while (first_beats[PORT][CLASS] == seen) @(posedge clk);
        wait_cycles(random_range(RNG_TEST, 0, 1500));
        flush_queue(QID);
        cmd_collect(0);
        flushed_at = cycle;
        seen = first_beats[PORT][CLASS];
        while (first_beats[PORT][CLASS] == seen && cycle - flushed_at < 20000) @(posedge clk);
        if (first_beats[PORT][CLASS] == seen) tb_error("the queue sent nothing in 20,000 cycles after its flush");
        if (cycle - flushed_at > longest) longest = cycle - flushed_at;
      end
      stop_traffic = 1'b1;
    end
  join

  measured($sformatf("%0d flushes of a queue shaped to 100 Mb/s while in the wheel: %0d packets flushed, the next departure at most %0d cycles after a flush completed (a wait is 2,856 cycles)",
                     flushes, gm_flushed(), longest));
  set_shaper(SHAPER_QUEUE, QID, 0, 0, 0, 0, 1'b0);
  cmd_collect(0);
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
// and an excess rate caps a strict class beside a weighted one, on congested
// ports. Each queue holds more than the eight packets its class can have
// pending, so that it stays backlogged in the scheduler.
task automatic test_shape_classes();
  localparam int CIR_PORT = 14;
  localparam int EIR_PORT = 15;
  localparam int DEPTH = 200;
  int window = 300000;
  int bursts;
  int longest;
  real cir_rate;
  real eir_rate;
  real cir_error;
  real eir_error;

  void'($value$plusargs("window=%d", window));
  reg_write(reg_node_cfg(CIR_PORT, 7), NODE_CFG_STRICT | MTU_BYTES);
  reg_write(reg_node_cfg(EIR_PORT, 4), NODE_CFG_STRICT | MTU_BYTES);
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
    keep_backlogged(150, 0, 7, 1518, 1518, DEPTH);
    keep_backlogged(151, 1, 2, 1518, 1518, DEPTH);
    keep_backlogged(152, 2, 4, 1518, 1518, DEPTH);
    keep_backlogged(153, 3, 3, 1518, 1518, DEPTH);
    begin
      phase = "class shapers";
      wait_cycles(window);
      stop_traffic = 1'b1;
    end
  join

  void'(reopened_rate(2, 2000, 48, bursts, longest));
  cir_rate = fitted_rate(2, 2000);
  cir_error = cir_rate / 10.0e9 - 1.0;
  measured($sformatf("weighted class 2 with a committed rate of 10 Gb/s beside strict class 7 on a port of about 50 Gb/s, %0d cycles: %.4f Gb/s, error %.4f %% (target 0.05 %%), class 7 %.2f Gb/s, at most %0d packets per opening (bound 12 plus one)",
                     window, cir_rate / 1.0e9, 100.0 * cir_error, gbps(class_bytes[CIR_PORT][7], cycle), longest));
  if (bursts < 10 || cir_error > 0.0005 || cir_error < -0.0005) tb_error("the committed rate of class 2 was not held");
  if (longest > 13) tb_error($sformatf("class 2 sent %0d packets per opening", longest));
  void'(reopened_rate(3, 2000, 48, bursts, longest));
  eir_rate = fitted_rate(3, 2000);
  eir_error = eir_rate / 5.0e9 - 1.0;
  measured($sformatf("strict class 4 with an excess rate of 5 Gb/s beside unshaped weighted class 3, %0d cycles: %.4f Gb/s, error %.4f %% (target 0.05 %%), class 3 %.2f Gb/s, at most %0d packets per opening (bound 12 plus one)",
                     window, eir_rate / 1.0e9, 100.0 * eir_error, gbps(class_bytes[EIR_PORT][3], cycle), longest));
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
                     idle, level, expected_low, expected_high, longint'(idle) >> TIME_W));
  if (level < expected_low || level > expected_high) tb_error($sformatf("PORT_LEVEL %0d after the idle time", level));

  wait_cycles(2 * idle);
  reg_read(reg_port_level(PORT), level);
  measured($sformatf("after %0d more idle cycles: level %0d bytes, expected the burst %0d", 2 * idle, level, BURST));
  if (level != BURST) tb_error($sformatf("PORT_LEVEL %0d, expected the burst", level));

  // From the full bucket three packets take it to 116, 32 and -52 bytes, and
  // the fourth waits for the refill, counted from the first charge since the
  // bucket stays below its burst from then on. The packets come 60 cycles
  // apart, so that each finds the charges before it in the level. The first
  // charge meets a full bucket and may lose 24 cycles of refill, and the
  // bucket may open 24 cycles late.
  phase = "refill after the idle time";
  record_stream(0, PORT, 1);
  for (int packet = 0; packet < 4; packet++) begin
    offer(make_packet(160, 0, 1, 64, FAULT_NONE));
    wait_cycles(60);
  end
  while (stream_count[0] < 4) @(posedge clk);
  burst_count = 0;
  for (int index = 0; index < 4; index++)
    if (stream_cycles[0][index] - stream_cycles[0][0] < 1000) burst_count++;
  gap = stream_cycles[0][3] - stream_cycles[0][0];
  wait_cycles_ideal = gm_shape_wait(longint'(BURST - 3 * 84) * (1 << 24), RATE);
  measured($sformatf("%0d packets 60 cycles apart left at once (3 from the burst), the fourth %0d cycles after the first, ideal %0d (target never early, at most 48 late, plus 8 either way for the egress)",
                     burst_count, gap, wait_cycles_ideal));
  if (burst_count != 3 || gap < wait_cycles_ideal - 8 || gap > wait_cycles_ideal + 48 + 8)
    tb_error($sformatf("%0d packets at once, the fourth %0d cycles after the first, ideal %0d", burst_count, gap,
                       wait_cycles_ideal));
endtask

// Three queues of one class on a congested port under the fairness check.
// The first is shaped to a rate it never reaches and the second is not, and
// both send 64-byte packets, so the shaped queue's bucket is hot within a
// visit and cold at the next.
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
          offer(make_packet(queues[index], 1, 3, index < 2 ? 64 : random_range(RNG_TEST, 64, 1500), FAULT_NONE));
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
  measured($sformatf("%0d cycles on port %0d at 25 %% ready: a queue shaped to 100 Gb/s and an unshaped queue with 64-byte packets, and an unshaped queue of 64 to 1,500 bytes, served %.2f, %.2f and %.2f quanta",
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
    "shape_sparse": test_shape_sparse();
    "shape_hot": test_shape_hot();
    "shape_many": test_shape_many();
    "shape_load": test_shape_load();
    "shape_move": test_shape_move();
    "shape_flush": test_shape_flush();
    "shape_port": test_shape_port();
    "shape_classes": test_shape_classes();
    "shape_idle": test_shape_idle();
    "shape_fair": test_shape_fair();
    "shape_commands": test_shape_commands();
    default: fail($sformatf("unknown test %s", name));
  endcase
  gm_pfc_report();
endtask
