// Shaping tests, and the selection of the flow-control and shaping tests

localparam int SHAPER_QUEUE = 0;
localparam int SHAPER_CIR = 1;
localparam int SHAPER_EIR = 2;
localparam int SHAPER_PORT = 3;
localparam int CHARGE_OVERHEAD = 20;
localparam int MAX_DEPARTURES = 100000;

function automatic int reg_port_level(int port);
  return 'h1C80 + 4 * port;
endfunction

// Departures of up to eight streams (a port, one class of a port, or one
// queue on whatever port it leaves by) at the egress, with the bytes each
// charges
localparam int STREAMS = 8;
longint stream_cycles[STREAMS][MAX_DEPARTURES];
int stream_charges[STREAMS][MAX_DEPARTURES];
int stream_count[STREAMS];
int stream_port[STREAMS] = '{default: -1};
int stream_class[STREAMS];
int stream_queue[STREAMS] = '{default: -1};

function automatic void record_stream(int index, int port, int cls);
  stream_count[index] = 0;
  stream_port[index] = port;
  stream_class[index] = cls;
  stream_queue[index] = -1;
endfunction

function automatic void record_queue_stream(int index, int qid);
  stream_count[index] = 0;
  stream_port[index] = -1;
  stream_queue[index] = qid;
endfunction

function automatic void stop_stream(int index);
  stream_port[index] = -1;
  stream_queue[index] = -1;
endfunction

function automatic void record_departure(int qid, int port, int cls, int length);
  watch_departure(qid, port, length);
  for (int index = 0; index < STREAMS; index++)
    if ((stream_queue[index] >= 0 ? stream_queue[index] == qid
         : stream_port[index] == port && (stream_class[index] < 0 || stream_class[index] == cls))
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

// Largest lag, in cycles beyond the bound, of a stream behind its bucket: the
// refill of F(k) - F(j) over the charges of departures j to k-1, less the
// 9 cycles of a decision up to 8 cycles after its bucket opens, the
// allowed delay and the egress variation
function automatic real stream_lag(int index, longint from_cycle, longint rate, int delay, int variation);
  longint origin = -1;
  longint charged = 0;
  longint highest = 0;
  longint worst = -(longint'(1) << 62);
  for (int k = 0; k < stream_count[index]; k++) begin
    longint credit;
    if (stream_cycles[index][k] < from_cycle) continue;
    if (origin < 0) origin = stream_cycles[index][k];
    credit = (charged << 24) - rate * (stream_cycles[index][k] - origin);
    if (highest - credit > worst) worst = highest - credit;
    if (credit > highest) highest = credit;
    charged += stream_charges[index][k];
  end
  return real'(worst) / real'(rate) - 9 - delay - variation;
endfunction

// Queues sending together: each must keep its rate within 0.05 % (least
// squares over its departures), stay within its bucket and fall behind it
// by no more than the bound plus the round-robin delay of the ports
task automatic check_together(real rates[$], longint codes[$], int bursts[$], int first, int offset, longint from_cycle,
                              int round_robin, int variation, int window);
  for (int index = first; index < rates.size(); index++) begin
    int qid = 130 + offset + index;
    real rate = fitted_rate(index, from_cycle);
    real error = rate / gm_shape_rate_bps(codes[index]) - 1.0;
    real excess = stream_excess(index, 0, codes[index], bursts[index], variation);
    real lag = stream_lag(index, from_cycle, codes[index], round_robin, variation);
    gm_shape_untrack(qid);
    stop_stream(index);
    measured($sformatf("queue shaped to %.3f Mb/s among %0d sending together, burst %0d bytes, 64-byte packets, %0d cycles: %.4f Mb/s, error %.4f %% (target 0.05 %%), worst excess over the bucket %.1f bytes (bound 0), worst lag %.1f cycles beyond 8 plus %0d of round robin and %0d of egress variation (bound 0)",
                       rates[index] / 1.0e6, rates.size() - first, bursts[index], window, rate / 1.0e6, 100.0 * error,
                       excess, lag, round_robin, variation));
    if (stream_count[index] >= MAX_DEPARTURES) tb_error($sformatf("queue %0d: departure record full", qid));
    if (error > 0.0005 || error < -0.0005)
      tb_error($sformatf("queue %0d at %.4f Mb/s against %.4f Mb/s", qid, rate / 1.0e6, rates[index] / 1.0e6));
    if (excess > 0.0) tb_error($sformatf("queue %0d exceeded its bucket by %.1f bytes", qid, excess));
    if (lag > 0.0) tb_error($sformatf("queue %0d fell %.1f cycles beyond the bound behind its bucket", qid, lag));
  end
  for (int index = first; index < rates.size(); index++)
    set_shaper(SHAPER_QUEUE, 130 + offset + index, 0, 0, 0, 0, 1'b0);
  cmd_collect(0);
endtask

// Shaped queues, one per port from port 0 and each kept backlogged, against
// the model's ideal departure times and their long-run rates. The burst is
// one charge of the longest packet, and longest[i] above 64 mixes lengths.
// A lone queue is the only one sending. Queues sending together need the
// refill of the longest round-robin delay of their ports on top of that
// charge, and their decisions may wait that long as well. With together set
// they are checked by their departures alone.
task automatic run_lone_queues(real rates[$], int longest[$], int depth[$], int window, int first, int offset = 0,
                               bit together = 1'b0);
  int variation = 4;
  int round_robin = 16;
  bit rivals = rates.size() - first > 1;
  int allowed_late = 0;
  longint codes[$];
  int bursts[$];
  int order[$];
  longint start;

  void'($value$plusargs("variation=%d", variation));
  void'($value$plusargs("round_robin=%d", round_robin));
  if (rivals) allowed_late = round_robin;
  stop_traffic = 1'b0;
  backlog_members = 0;
  backlog_turn = 0;
  enable_ports((16'hFFFF >> (16 - rates.size())) << offset);
  foreach (rates[index]) begin
    codes.push_back(gm_shape_rate_code(rates[index]));
    bursts.push_back(longest[index] + CHARGE_OVERHEAD);
    if (rivals) bursts[index] += int'((round_robin * codes[index] + (1 << 24) - 1) >> 24);
    if (index < first) continue;
    create_queue(130 + offset + index, offset + index, 0);
    set_shaper(SHAPER_QUEUE, 130 + offset + index, 0, 0, codes[index], bursts[index]);
    order.push_back(index);
  end
  cmd_collect(0);
  for (int index = first; index < rates.size(); index++)
    if (together) begin
      gm_shape_meter(130 + offset + index, codes[index], bursts[index], CHARGE_OVERHEAD, variation);
      record_queue_stream(index, 130 + offset + index);
    end else begin
      gm_shape_track(130 + offset + index, codes[index], bursts[index], CHARGE_OVERHEAD,
                     longint'(bursts[index]) << 24, variation);
      gm_shape_allow_late(130 + offset + index, allowed_late);
    end

  // Each queue gets its depth and its burst while its class is paused, so
  // that it starts with a backlog and a full bucket. Shared from the start,
  // the ingress would give the fastest queue one packet in every few cycles,
  // and long packets come in later than a full bucket sends them. The classes
  // resume 300 cycles apart, lowest rate first, because the first bursts of
  // long packets on seven ports at once would wait for the egress.
  foreach (order[position]) pfc_send(offset + order[position], 8'h01, 65535);
  wait_cycles(4);
  foreach (order[position])
    prefill_queue(130 + offset + order[position], offset + order[position], 0, 64, longest[order[position]],
                  depth[order[position]], bursts[order[position]] + longest[order[position]] + CHARGE_OVERHEAD);
  wait_ingress_idle();
  wait_cycles(50);
  for (int index = first; index < rates.size(); index++)
    fork
      automatic int queue = index;
      keep_backlogged(130 + offset + queue, offset + queue, 0, 64, longest[queue], depth[queue]);
    join_none
  order.sort() with (codes[item]);
  foreach (order[position]) begin
    pfc_send(offset + order[position], 8'h01, 0);
    if (position < order.size() - 1) wait_cycles(300);
  end
  start = cycle;
  phase = "lone shaped queues";
  wait_cycles(window);
  stop_traffic = 1'b1;
  wait fork;

  if (together) begin
    check_together(rates, codes, bursts, first, offset, start + 2000, round_robin, variation, window);
    return;
  end
  for (int index = first; index < rates.size(); index++) begin
    int qid = 130 + offset + index;
    real measured_bps = gm_shape_measured_bps(qid);
    real error = measured_bps / rates[index] - 1.0;
    gm_shape_untrack(qid);
    measured($sformatf("queue shaped to %.3f Mb/s (mean wait %.2f cycles), burst %0d bytes, %0s packets, %0d cycles%0s: %.4f Mb/s over %0d held-back departures, error %.4f %% (target 0.05 %%), departures %0d to %0d cycles from the ideal (target 8 late%0s, plus %0d either way for the egress)",
                       rates[index] / 1.0e6, 84.0 * (1 << 24) / codes[index], bursts[index],
                       longest[index] > 64 ? $sformatf("64- to %0d-byte", longest[index]) : "64-byte", window,
                       rivals ? $sformatf(", %0d queues sending", rates.size() - first) : "", measured_bps / 1.0e6,
                       gm_shape_bound_departures(qid), 100.0 * error, gm_shape_worst(qid, 0), gm_shape_worst(qid, 1),
                       rivals ? $sformatf(" plus %0d of round robin", allowed_late) : "", variation));
    // With few held-back departures the rate window holds few charges, and
    // it is the departure bound that holds the measure to the rate: the two
    // ends can move by the spread of the bound and one cycle of refill, on
    // top of the rounding of the rate code.
    if (gm_shape_bound_departures(qid) >= 2 && gm_shape_bound_departures(qid) < 10) begin
      real coded = gm_shape_rate_bps(codes[index]) / rates[index] - 1.0;
      real spread = real'(9 + allowed_late + 2 * variation) / gm_shape_span(qid);
      measured($sformatf("queue shaped to %.3f Mb/s: only %0d held-back departures over %0d cycles, so the departure bound is what bounds the rate. It holds the measure within %.4f %% of the rate of code %0d, which lies %.4f %% from %.3f Mb/s, so within %.4f %% in all (target 0.05 %%). Both are checked.",
                         rates[index] / 1.0e6, gm_shape_bound_departures(qid), gm_shape_span(qid), 100.0 * spread,
                         codes[index], 100.0 * coded, rates[index] / 1.0e6,
                         100.0 * (spread + (coded < 0.0 ? -coded : coded))));
    end
    if (gm_shape_bound_departures(qid) < 2)
      tb_error($sformatf("queue %0d had %0d held-back departures, too few to measure", qid,
                         gm_shape_bound_departures(qid)));
    else if (error > 0.0005 || error < -0.0005)
      tb_error($sformatf("queue %0d at %.4f Mb/s against %.4f Mb/s", qid, measured_bps / 1.0e6, rates[index] / 1.0e6));
    if (gm_shape_worst(qid, 1) > 8 + allowed_late + variation || gm_shape_worst(qid, 0) < -variation)
      tb_error($sformatf("queue %0d left %0d to %0d cycles from its ideal times", qid, gm_shape_worst(qid, 0),
                         gm_shape_worst(qid, 1)));
  end

  // The low rates would hold the drain for a wait of the bucket per packet
  for (int index = first; index < rates.size(); index++)
    set_shaper(SHAPER_QUEUE, 130 + offset + index, 0, 0, 0, 0, 1'b0);
  cmd_collect(0);
endtask

// A lone shaped queue on each of seven ports at 1 Mb/s to 100 Gb/s
task automatic test_shape_rates();
  real rates[$] = '{1.0e6, 10.0e6, 100.0e6, 1.0e9, 10.0e9, 25.0e9, 100.0e9};
  int depth[$] = '{4, 4, 4, 8, 16, 32, 32};
  int longest[$];
  int window = 850000;
  int first = 0;

  // +first=N leaves out the N lowest rates, for a window too short for them
  void'($value$plusargs("window=%d", window));
  void'($value$plusargs("first=%d", first));
  foreach (rates[index]) begin
    // Mixed lengths are kept short enough at the low rates for a few
    // departures in the window
    longest.push_back(64);
    if ($test$plusargs("mixed")) begin
      longest[index] = int'(rates[index] / 8.0 / CLOCK_HZ * window / 4.0) - CHARGE_OVERHEAD;
      if (longest[index] > 1500) longest[index] = 1500;
      if (longest[index] < 100) longest[index] = 100;
    end
  end
  run_lone_queues(rates, longest, depth, window, first);
endtask

// Rate in b/s at which 64-byte charges come a mean of wait + 0.25 cycles
// apart, so that three waits in four are exactly that many cycles and the
// others one more
function automatic real rate_for_wait(int wait_cycles);
  return 8.0 * CLOCK_HZ * (64 + CHARGE_OVERHEAD) / (wait_cycles + 0.25);
endfunction

// Lone queues where the shaper's loop is tightest: 64-byte packets at 25,
// 50 and 100 Gb/s, and at rates whose waits fall one cycle past the soon
// window (a queue that opens within it stays in its class list) and one
// cycle past the rejoin lead. Each runs alone for the window, one after the
// other, or all at once on their own ports with +together, where each has
// a burst of one charge plus +round_robin cycles of its rate. +gbits=N,
// +mbits=N or +kbits=N runs one lone queue at N Gb/s, Mb/s or kb/s instead.
task automatic test_shape_loop();
  int soon_window = 15;
  int rejoin_lead = 8;
  int window = 850000;
  int gbits = 0;
  int mbits = 0;
  int kbits = 0;
  real rates[$];
  int longest[$] = '{64, 64, 64, 64, 64};
  int depth[$] = '{32, 32, 32, 32, 32};

  void'($value$plusargs("soon_window=%d", soon_window));
  void'($value$plusargs("rejoin_lead=%d", rejoin_lead));
  void'($value$plusargs("window=%d", window));
  void'($value$plusargs("gbits=%d", gbits));
  void'($value$plusargs("mbits=%d", mbits));
  void'($value$plusargs("kbits=%d", kbits));
  if (gbits > 0) mbits = gbits * 1000;
  if (mbits > 0) kbits = mbits * 1000;
  rates = '{25.0e9, 50.0e9, 100.0e9, rate_for_wait(soon_window + 1), rate_for_wait(rejoin_lead + 1)};
  if (kbits > 0) begin
    if ($test$plusargs("together")) tb_error("+gbits, +mbits and +kbits run one lone queue and take no +together");
    rates = '{kbits * 1.0e3};
  end
  if (kbits == 0)
    measured($sformatf("soon window %0d cycles and rejoin lead %0d cycles, waits of %0d and %0d cycles%0s",
                       soon_window, rejoin_lead, soon_window + 1, rejoin_lead + 1,
                       $test$plusargs("together") ? ", all queues at once" : ", one queue at a time"));
  if ($test$plusargs("together")) begin
    run_lone_queues(rates, longest, depth, window, 0, 0, 1'b1);
  end else begin
    foreach (rates[index]) begin
      real one_rate[$] = '{rates[index]};
      int one_longest[$] = '{64};
      int one_depth[$] = '{32};
      run_lone_queues(one_rate, one_longest, one_depth, window, 0, index);
    end
  end
endtask

// Keeps every listed queue that is not held at a depth of at least the given
// cells, offering one packet per cycle at most and looking at up to 32 queues
// per cycle
bit meter_hold[MAX_QUEUES];

task automatic feed_queues(int queues[$], int length_min, int length_max, int cells);
  int next = 0;
  while (!stop_traffic) begin
    if (send_queue.size() < 2)
      for (int tries = 0; tries < 32; tries++) begin
        int qid = queues[next];
        next = (next + 1) % queues.size();
        if (!meter_hold[qid] && gm_queue_cells(qid) < cells) begin
          offer(make_packet(qid, qid % NUM_PORTS, 0, random_range(RNG_TEST, length_min, length_max), FAULT_NONE));
          break;
        end
      end
    @(posedge clk);
  end
endtask

// Starts the meter of each backlogged queue at a departure whose bucket is
// exactly full. Every feed is held, and each queue is metered and fed again
// once it has been empty for the refill of its burst plus one charge, which
// its level after its last decision needs at most to reach the burst. The
// queue then gets the packets that its burst lets go at once and one more,
// so that it is still backlogged when its bucket closes. Left to the feed's
// round over all queues, the packet after the burst could come after the
// bucket had filled again, and the queue would read one packet short.
task automatic meter_from_full(int queues[$], longint code, int burst, int length, int variation);
  longint refill = gm_shape_wait(-(longint'(2 * burst) << 24), code) + 16;
  int backlog = burst / (length + CHARGE_OVERHEAD) + 1;
  longint empty_since[$];
  int left = queues.size();

  foreach (queues[index]) begin
    meter_hold[queues[index]] = 1'b1;
    empty_since.push_back(-1);
  end
  while (left > 0) begin
    wait_cycles(16);
    foreach (queues[index]) begin
      int qid = queues[index];
      if (!meter_hold[qid]) continue;
      if (empty_since[index] < 0 && gm_queue_cells(qid) == 0) empty_since[index] = cycle;
      if (empty_since[index] >= 0 && cycle - empty_since[index] >= refill) begin
        gm_shape_meter(qid, code, burst, CHARGE_OVERHEAD, variation);
        repeat (backlog) offer(make_packet(qid, qid % NUM_PORTS, 0, length, FAULT_NONE));
        meter_hold[qid] = 1'b0;
        left--;
      end
    end
  end
endtask

// Rates of queues metered from a full bucket, up to their last departure in
// the window. With D the decisions, F the first beats, C the charges of the
// departures before the last one, L the level at the last decision and
// lost the refill that a full bucket turned away, C = B + R (D(last) -
// D(first)) - lost - L. As L is zero or more, (C - B) / (F(last) - F(first)
// + spread) is at most the rate less the lost refill, where spread bounds
// how much the delays of the two first beats after their decisions differ.
// So a queue that reads within 0.05 % of its rate by this measure has lost
// no more than that, and the model's check that no run of departures
// exceeds the bucket bounds it from above.
task automatic check_metered(int queues[$], longint code, int burst, int spread, output real lowest,
                             output real highest, output int outside);
  real target = gm_shape_rate_bps(code);
  lowest = 1.0e12;
  highest = 0.0;
  outside = 0;
  foreach (queues[index]) begin
    int qid = queues[index];
    real rate = 0.0;
    real error;
    if (gm_shape_bound_departures(qid) >= 2)
      rate = 8.0 * CLOCK_HZ * (gm_shape_window_bytes(qid) - burst) / (gm_shape_span(qid) + spread);
    error = rate / target - 1.0;
    gm_shape_untrack(qid);
    if (gm_shape_over_service(qid) != 0 || error > 0.0005 || error < -0.0005) begin
      if (outside < 5)
        tb_error($sformatf("queue %0d shaped to %.4f Mb/s sent %.4f Mb/s from a full bucket over %0d departures, %0d beyond its bucket",
                           qid, target / 1.0e6, rate / 1.0e6, gm_shape_bound_departures(qid) + 1,
                           gm_shape_over_service(qid)));
      outside++;
    end
    if (rate < lowest) lowest = rate;
    if (rate > highest) highest = rate;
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
  // Two first beats on the one sending port differ in delay by the 4 cycles
  // either way of the egress, and by up to seven one-beat packets pending
  // ahead of one of them
  int spread = 2 * 4 + 7;
  longint code = gm_shape_rate_code(0.19e9);
  int queues[$];
  longint start_packets;
  real lowest;
  real highest;
  int outside;
  real carried;
  real target;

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
      start_packets = cycle;
      meter_from_full(queues, code, 64 + CHARGE_OVERHEAD, 64, variation);
      if (cycle - start_packets < warmup) wait_cycles(warmup - int'(cycle - start_packets));
      start_packets = port_packets[PORT];
      wait_cycles(window);
      stop_traffic = 1'b1;
    end
  join

  check_metered(queues, code, 64 + CHARGE_OVERHEAD, spread, lowest, highest, outside);
  carried = (port_packets[PORT] - start_packets) * CLOCK_HZ / window / 1.0e6;
  target = count * gm_shape_rate_bps(code) / (8.0 * (64 + CHARGE_OVERHEAD)) / 1.0e6;
  measured($sformatf("%0d queues shaped to %.4f Gb/s with 64-byte packets on port %0d shaped to 100 Gb/s: %.2f Mpps over %0d cycles against %.2f Mpps for the queues' rates (target within 0.05 %%), queues from %.4f to %.4f Mb/s from a full bucket, %0d outside 0.05 %%",
                     count, gm_shape_rate_bps(code) / 1.0e9, PORT, carried, window, target, lowest / 1.0e6,
                     highest / 1.0e6, outside));
  if (carried < target * 0.9995)
    tb_error($sformatf("port %0d carried %.2f Mpps against %.2f", PORT, carried, target));
endtask

// 1,024 queues shaped to 0.19 Gb/s over 16 ports and four classes each,
// under class committed and excess rates and port shapers a little above
// their queues' sums, at about 290 M packets per second. Every queue must
// keep its rate.
task automatic test_shape_load();
  int count = 1024;
  int warmup = 20000;
  int window = 300000;
  int variation = 200;
  // Two first beats differ in delay by the 4 cycles either way of the
  // egress, and by up to 127 one-beat packets pending on the 16 ports ahead
  // of one of them
  int spread = 2 * 4 + NUM_PORTS * 8 - 1;
  longint code = gm_shape_rate_code(0.19e9);
  int queues[$];
  longint start_packets;
  longint start_bytes[NUM_PORTS];
  real lowest;
  real highest;
  int outside;
  real port_lowest = 1.0e12;
  real port_highest = 0.0;
  real carried;
  real target;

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
      start_packets = cycle;
      meter_from_full(queues, code, 64 + CHARGE_OVERHEAD, 64, variation);
      if (cycle - start_packets < warmup) wait_cycles(warmup - int'(cycle - start_packets));
      start_packets = egress_packets;
      for (int port = 0; port < NUM_PORTS; port++) start_bytes[port] = port_packets[port];
      wait_cycles(window);
      stop_traffic = 1'b1;
    end
  join

  check_metered(queues, code, 64 + CHARGE_OVERHEAD, spread, lowest, highest, outside);
  for (int port = 0; port < NUM_PORTS; port++) begin
    real rate = 8.0 * (64 + CHARGE_OVERHEAD) * (port_packets[port] - start_bytes[port]) * CLOCK_HZ / window;
    if (rate < port_lowest) port_lowest = rate;
    if (rate > port_highest) port_highest = rate;
  end
  carried = (egress_packets - start_packets) * CLOCK_HZ / window / 1.0e6;
  target = count * gm_shape_rate_bps(code) / (8.0 * (64 + CHARGE_OVERHEAD)) / 1.0e6;
  measured($sformatf("%0d queues shaped to %.4f Gb/s under shaped classes and ports: %.2f Mpps over %0d cycles against %.2f Mpps for the queues' rates (target within 0.05 %%), queues from %.4f to %.4f Mb/s from a full bucket, %0d outside 0.05 %%, ports %.3f to %.3f Gb/s charged against their 12.5 Gb/s",
                     count, gm_shape_rate_bps(code) / 1.0e9, carried, window, target, lowest / 1.0e6, highest / 1.0e6,
                     outside, port_lowest / 1.0e9, port_highest / 1.0e9));
  if (carried < target * 0.9995) tb_error($sformatf("the egress carried %.2f Mpps against %.2f", carried, target));
endtask

// Cycles in which the scheduler refuses an activation and in which the queue
// manager holds the enqueue stream, counted while a test asks for it
bit count_holds;
longint act_refused_cycles;
longint enq_held_cycles;

`ifndef GTM_NETLIST
always @(posedge clk) begin
  if (count_holds) begin
    if (dut.act_valid && !dut.act_ready) act_refused_cycles++;
    if (dut.enq_valid && !dut.enq_ready) enq_held_cycles++;
  end
end
`endif

// Offers a 64-byte packet to a queue only once its packets before have left
// the egress, so that each one finds its queue empty. The queues are looked
// at 32 per cycle, and those found ready wait in turn for the ingress, so
// that no queue waits a whole round of the others.
longint feed_offered[MAX_QUEUES];
bit feed_ready[MAX_QUEUES];

task automatic feed_empty_queues(int queues[$]);
  int next = 0;
  int ready[$];
  while (!stop_traffic) begin
    for (int tries = 0; tries < 32; tries++) begin
      int qid = queues[next];
      next = (next + 1) % queues.size();
      if (!meter_hold[qid] && !feed_ready[qid] && queue_bytes[qid] == 64 * feed_offered[qid]) begin
        feed_ready[qid] = 1'b1;
        ready.push_back(qid);
      end
    end
    if (send_queue.size() < 2 && ready.size() != 0) begin
      int qid = ready.pop_front();
      offer(make_packet(qid, qid % NUM_PORTS, 0, 64, FAULT_NONE));
      feed_offered[qid]++;
      feed_ready[qid] = 1'b0;
    end
    @(posedge clk);
  end
endtask

// 1,024 queues shaped to 200 Gb/s in all, whose every 64-byte packet finds its
// queue empty and out of its list, so that each packet brings an activation
// and a return through the activation path. The scheduler must never refuse
// an activation, and every queue must keep its rate.
task automatic test_shape_empty();
  int count = 1024;
  int warmup = 20000;
  int window = 300000;
  int variation = 200;
  // As in shape_load, two first beats differ in delay by up to 135 cycles,
  // which a window of 300,000 cycles reads as 0.045 %
  int spread = 2 * 4 + NUM_PORTS * 8 - 1;
  longint code = gm_shape_rate_code(200.0e9 / 1024);
  int burst = 64 + CHARGE_OVERHEAD;
  longint refill = gm_shape_wait(-(longint'(2 * burst) << 24), code) + 16;
  int queues[$];
  longint start_packets;
  real lowest;
  real highest;
  int outside;
  real carried;
  real target;

  void'($value$plusargs("window=%d", window));
  enable_ports(16'hFFFF);
  for (int qid = 0; qid < count; qid++) begin
    create_queue(qid, qid % NUM_PORTS, (qid / NUM_PORTS) % 4);
    set_shaper(SHAPER_QUEUE, qid, 0, 0, code, burst);
    queues.push_back(qid);
    feed_offered[qid] = 0;
    feed_ready[qid] = 1'b0;
    meter_hold[qid] = 1'b1;
  end
  cmd_collect(0);

  fork
    feed_empty_queues(queues);
    begin
      phase = "1,024 shaped queues found empty by every packet";
      // Every bucket is full after the setting, so each queue is metered
      // from its first packet
      wait_cycles(int'(refill));
      foreach (queues[index]) begin
        gm_shape_meter(queues[index], code, burst, CHARGE_OVERHEAD, variation);
        meter_hold[queues[index]] = 1'b0;
      end
      wait_cycles(warmup);
      act_refused_cycles = 0;
      enq_held_cycles = 0;
      count_holds = 1'b1;
      start_packets = egress_packets;
      wait_cycles(window);
      count_holds = 1'b0;
      stop_traffic = 1'b1;
    end
  join

  check_metered(queues, code, burst, spread, lowest, highest, outside);
  carried = (egress_packets - start_packets) * CLOCK_HZ / window / 1.0e6;
  target = count * gm_shape_rate_bps(code) / (8.0 * burst) / 1.0e6;
  measured($sformatf("%0d queues shaped to %.4f Gb/s, every 64-byte packet finding its queue empty: %.2f Mpps over %0d cycles against %.2f Mpps for the queues' rates, queues from %.4f to %.4f Mb/s from a full bucket, %0d outside 0.05 %%, activations refused in %0d cycles and the enqueue stream held in %0d",
                     count, gm_shape_rate_bps(code) / 1.0e9, carried, window, target, lowest / 1.0e6,
                     highest / 1.0e6, outside, act_refused_cycles, enq_held_cycles));
  if (act_refused_cycles != 0)
    tb_error($sformatf("the scheduler refused activations in %0d of %0d cycles", act_refused_cycles, window));
  if (carried < target * 0.9995) tb_error($sformatf("the egress carried %.2f Mpps against %.2f", carried, target));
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
    measured($sformatf("port %0d shaped to %.0f Gb/s: %.4f Gb/s over %0d openings, error %.4f %% (target 0.05 %%), at most %0d packets per opening (bound one plus one past the closing)",
                       ports[index], rates[index] / 1.0e9, rate / 1.0e9, bursts, 100.0 * error, longest));
    if (bursts < 10 || error > 0.0005 || error < -0.0005)
      tb_error($sformatf("port %0d sent %.4f Gb/s against %.0f", ports[index], rate / 1.0e9, rates[index] / 1.0e9));
    if (longest > 2) tb_error($sformatf("port %0d sent %0d packets per opening", ports[index], longest));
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
  measured($sformatf("weighted class 2 with a committed rate of 10 Gb/s beside strict class 7 on a port of about 50 Gb/s, %0d cycles: %.4f Gb/s, error %.4f %% (target 0.05 %%), class 7 %.2f Gb/s, at most %0d packets per opening (bound one plus one past the closing)",
                     window, cir_rate / 1.0e9, 100.0 * cir_error, gbps(class_bytes[CIR_PORT][7], cycle), longest));
  if (bursts < 10 || cir_error > 0.0005 || cir_error < -0.0005) tb_error("the committed rate of class 2 was not held");
  if (longest > 2) tb_error($sformatf("class 2 sent %0d packets per opening", longest));
  void'(reopened_rate(3, 2000, 48, bursts, longest));
  eir_rate = fitted_rate(3, 2000);
  eir_error = eir_rate / 5.0e9 - 1.0;
  measured($sformatf("strict class 4 with an excess rate of 5 Gb/s beside unshaped weighted class 3, %0d cycles: %.4f Gb/s, error %.4f %% (target 0.05 %%), class 3 %.2f Gb/s, at most %0d packets per opening (bound one plus one past the closing)",
                     window, eir_rate / 1.0e9, 100.0 * eir_error, gbps(class_bytes[EIR_PORT][3], cycle), longest));
  if (bursts < 10 || eir_error > 0.0005 || eir_error < -0.0005) tb_error("the excess rate of class 4 was not held");
  if (longest > 2) tb_error($sformatf("class 4 sent %0d packets per opening", longest));
endtask

// Exact class and port buckets over the decisions' charges, as the shaper
// takes them, counting charges made while the level is below zero
typedef struct {
  int     lane;
  int     index;
  longint rate;
  longint burst;
  longint level;
  longint since;
  bit     started;
  int     past;
  int     most_past;
  int     closings;
  int     charges;
  longint lowest;
} close_bucket_t;

close_bucket_t close_buckets[$];
longint close_cycles[3][$];
int close_bytes[3][$];

function automatic void close_watch(int lane, int index, longint rate, int burst);
  close_buckets.push_back('{lane: lane, index: index, rate: rate, burst: burst, level: 0, since: 0,
                            started: 1'b0, past: 0, most_past: 0, closings: 0, charges: 0,
                            lowest: longint'(burst) << 24});
endfunction

function automatic void close_charge(int slot, int bytes);
  longint one = 64'd1 << 24;
  close_buckets[slot].charges++;
  close_cycles[slot].push_back(cycle);
  close_bytes[slot].push_back(bytes);
  if (!close_buckets[slot].started) begin
    close_buckets[slot].level = close_buckets[slot].burst * one;
    close_buckets[slot].started = 1'b1;
  end else begin
    close_buckets[slot].level += close_buckets[slot].rate * (cycle - close_buckets[slot].since);
    if (close_buckets[slot].level > close_buckets[slot].burst * one)
      close_buckets[slot].level = close_buckets[slot].burst * one;
  end
  close_buckets[slot].since = cycle;
  if (close_buckets[slot].level < close_buckets[slot].lowest)
    close_buckets[slot].lowest = close_buckets[slot].level;
  if (close_buckets[slot].level < 0) begin
    close_buckets[slot].past++;
    if (close_buckets[slot].past > close_buckets[slot].most_past)
      close_buckets[slot].most_past = close_buckets[slot].past;
  end else begin
    close_buckets[slot].past = 0;
    if (close_buckets[slot].level < longint'(bytes) * one) close_buckets[slot].closings++;
  end
  close_buckets[slot].level -= longint'(bytes) * one;
endfunction

// The decision's charge as it enters the shaper, in the cycle after the
// decision. A netlist has no such names, so the gate-level run leaves it out.
`ifndef GTM_NETLIST
always @(posedge clk) begin
  if (close_buckets.size() != 0 && dut.u_shaper.i_charge_valid) begin
    int node;
    int bytes;
    node = int'(dut.u_shaper.i_charge_node);
    bytes = int'(dut.u_shaper.i_charge_len) + CHARGE_OVERHEAD;
    foreach (close_buckets[slot]) begin
      case (close_buckets[slot].lane)
        SHAPER_PORT: if (node / NUM_CLASSES == close_buckets[slot].index) close_charge(slot, bytes);
        SHAPER_EIR: if (node == close_buckets[slot].index) close_charge(slot, bytes);
        SHAPER_CIR:
          if (node == close_buckets[slot].index && dut.u_shaper.i_charge_committed) close_charge(slot, bytes);
        default: ;
      endcase
    end
  end
end
`endif

// Long-run rate of one watched bucket's charges from a cycle on, as the
// slope of the charged bytes over the charge cycles by least squares. Bits
// per second.
function automatic real charged_rate(int slot, longint from_cycle);
  real count = 0.0;
  real mean_cycle = 0.0;
  real mean_bytes = 0.0;
  real covariance = 0.0;
  real variance = 0.0;
  longint bytes;
  for (int pass = 0; pass < 2; pass++) begin
    bytes = 0;
    foreach (close_cycles[slot][k]) begin
      real x;
      real y;
      if (close_cycles[slot][k] < from_cycle) continue;
      x = real'(close_cycles[slot][k] - from_cycle);
      y = real'(bytes);
      if (pass == 0) begin
        count += 1.0;
        mean_cycle += x;
        mean_bytes += y;
      end else begin
        covariance += (x - mean_cycle) * (y - mean_bytes);
        variance += (x - mean_cycle) * (x - mean_cycle);
      end
      bytes += close_bytes[slot][k];
    end
    if (pass == 0 && count > 0.0) begin
      mean_cycle /= count;
      mean_bytes /= count;
    end
  end
  if (count < 3.0 || variance <= 0.0) return 0.0;
  return 8.0 * CLOCK_HZ * covariance / variance;
endfunction

// Class and port buckets kept closed by 64-byte packets at 25, 50 or
// 100 Gb/s (+rate), each with the burst the specification asks for, the
// largest charge plus 24 cycles of the rate. A port bucket on a port with two
// classes, an EIR bucket of a strict class beside an unshaped weighted class
// and, with +cir, a CIR bucket of a weighted class beside an unshaped strict
// class. The egress carries one beat per cycle, so at 100 Gb/s the CIR case
// runs alone (+cir_only). With 64-byte packets the margin holds a bucket
// before its exact level is below zero, so a run with lengths up to
// +length_max makes the level go below zero and must see it do so.
task automatic test_shape_close();
  localparam int PORT_PORT = 8;
  localparam int EIR_PORT = 9;
  localparam int CIR_PORT = 10;
  localparam int LENGTH = 64;
  int gbits = 25;
  bit with_cir = 1'b0;
  bit cir_only = 1'b0;
  int window;
  real rate_bps;
  longint rate;
  int burst;
  int length_max = LENGTH;
  int streams = 0;
  string names[3];
  int slots[3];

  void'($value$plusargs("rate=%d", gbits));
  if ($test$plusargs("cir")) with_cir = 1'b1;
  if ($test$plusargs("cir_only")) cir_only = 1'b1;
  window = 4_000_000 / gbits;
  void'($value$plusargs("window=%d", window));
  rate_bps = real'(gbits) * 1.0e9;
  rate = gm_shape_rate_code(rate_bps);
  void'($value$plusargs("length_max=%d", length_max));
  burst = length_max + CHARGE_OVERHEAD + int'((24 * rate + (64'd1 << 24) - 1) >> 24);

  if (!cir_only) begin
    enable_ports(1 << PORT_PORT | 1 << EIR_PORT | (with_cir ? 1 << CIR_PORT : 0));
    create_queue(160, PORT_PORT, 0);
    create_queue(161, PORT_PORT, 3);
    set_shaper(SHAPER_PORT, 0, PORT_PORT, 0, rate, burst);
    set_ready(PORT_PORT, READY_ALWAYS);
    record_stream(streams, PORT_PORT, -1);
    names[streams] = $sformatf("port %0d", PORT_PORT);
    slots[streams++] = close_buckets.size();
    close_watch(SHAPER_PORT, PORT_PORT, rate, burst);

    reg_write(reg_node_cfg(EIR_PORT, 4), NODE_CFG_STRICT | MTU_BYTES);
    create_queue(162, EIR_PORT, 4);
    create_queue(163, EIR_PORT, 3);
    set_shaper(SHAPER_EIR, 0, EIR_PORT, 4, rate, burst);
    set_ready(EIR_PORT, READY_ALWAYS);
    record_stream(streams, EIR_PORT, 4);
    names[streams] = $sformatf("EIR of class 4 on port %0d", EIR_PORT);
    slots[streams++] = close_buckets.size();
    close_watch(SHAPER_EIR, EIR_PORT * NUM_CLASSES + 4, rate, burst);
  end else begin
    enable_ports(1 << CIR_PORT);
  end
  if (with_cir || cir_only) begin
    reg_write(reg_node_cfg(CIR_PORT, 7), NODE_CFG_STRICT | MTU_BYTES);
    create_queue(164, CIR_PORT, 7);
    create_queue(165, CIR_PORT, 2);
    set_shaper(SHAPER_CIR, 0, CIR_PORT, 2, rate, burst);
    set_ready(CIR_PORT, READY_ALWAYS);
    record_stream(streams, CIR_PORT, 2);
    names[streams] = $sformatf("CIR of class 2 on port %0d", CIR_PORT);
    slots[streams++] = close_buckets.size();
    close_watch(SHAPER_CIR, CIR_PORT * NUM_CLASSES + 2, rate, burst);
  end
  cmd_collect(0);

  fork
    if (!cir_only) keep_backlogged(160, 0, 0, LENGTH, length_max, 48);
    if (!cir_only) keep_backlogged(161, 1, 3, LENGTH, length_max, 48);
    if (!cir_only) keep_backlogged(162, 2, 4, LENGTH, length_max, 48);
    if (!cir_only) keep_backlogged(163, 3, 3, LENGTH, length_max, 48);
    if (with_cir || cir_only) keep_backlogged(164, 4, 7, LENGTH, length_max, 48);
    if (with_cir || cir_only) keep_backlogged(165, 5, 2, LENGTH, length_max, 48);
    begin
      phase = "buckets closing under congestion";
      wait_cycles(window);
      stop_traffic = 1'b1;
    end
  join

  // The departures of a class count its service in every tier, so the
  // committed rate is taken from the charges of its CIR bucket
  for (int index = 0; index < streams; index++) begin
    close_bucket_t bucket = close_buckets[slots[index]];
    real departed = fitted_rate(index, 5000);
    real charged = charged_rate(slots[index], 5000);
    real fitted = bucket.lane == SHAPER_CIR ? charged : departed;
    real error = fitted / rate_bps - 1.0;
    measured($sformatf("%s shaped to %0d Gb/s with a burst of %0d: %.4f Gb/s over %0d packets, error %.4f %% (target 0.05 %%), departures %.4f Gb/s, lowest level at a decision %.1f bytes, %0d closing decisions in %0d, at most %0d packets past a closing decision (bound 1)",
                       names[index], gbits, burst, fitted / 1.0e9, bucket.charges, 100.0 * error,
                       departed / 1.0e9, real'(bucket.lowest) / 16777216.0, bucket.closings,
                       bucket.charges, bucket.most_past));
    if (stream_count[index] >= MAX_DEPARTURES)
      tb_error($sformatf("%s: more departures than the record holds", names[index]));
    if (bucket.charges < 1000) tb_error($sformatf("%s: only %0d charges", names[index], bucket.charges));
    if (error > 0.0005 || error < -0.0005)
      tb_error($sformatf("%s sent %.4f Gb/s against %0d", names[index], fitted / 1.0e9, gbits));
    if (length_max > LENGTH && bucket.closings < 100)
      tb_error($sformatf("%s: only %0d closing decisions", names[index], bucket.closings));
    if (bucket.most_past > 1)
      tb_error($sformatf("%s passed %0d packets after a closing decision", names[index], bucket.most_past));
  end
  for (int slot = 0; slot < 3; slot++) begin
    close_cycles[slot].delete();
    close_bytes[slot].delete();
  end
  close_buckets.delete();
endtask

// A port bucket of 1 Mb/s, idle for several wraps of the cycle counter in the
// build with a narrow TIME_W, read back partly refilled and then full
task automatic test_shape_idle();
  localparam int PORT = 3;
  localparam int BURST = 200;
  localparam int RATE = 4934;
  localparam int IDLE_ONCE_LIMIT = 2000;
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

  // A short run ends with one packet, which the partly refilled bucket lets go
  // at once, so that a departure follows the idle time across the wrap
  if ($test$plusargs("idle_once")) begin
    departure = first_beats[PORT][1];
    read_start = cycle;
    offer(make_packet(160, 0, 1, 64, FAULT_NONE));
    while (first_beats[PORT][1] == departure && cycle - read_start < IDLE_ONCE_LIMIT) @(posedge clk);
    measured($sformatf("packet after the idle time left %0d cycles after it was offered", cycle - read_start));
    if (first_beats[PORT][1] == departure) tb_error("no packet left after the idle time");
    return;
  end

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

// Keeps one queue at a depth of at least the given cells with packets of one
// length, while its hold flag is clear
bit feed_hold[MAX_QUEUES];

task automatic feed_backlog(int qid, int iport, int prio, int length, int cells);
  while (!stop_traffic) begin
    if (!feed_hold[qid] && gm_queue_cells(qid) < cells && send_queue.size() < 2)
      offer(make_packet(qid, iport, prio, length, FAULT_NONE));
    @(posedge clk);
  end
endtask

// Offers a queue packets up to the given cells and charged bytes at once, so
// that it is backlogged from its first departure, which its ideal times
// assume
task automatic prefill_queue(int qid, int iport, int prio, int length_min, int length_max, int cells,
                             int bytes = 0);
  int offered = 0;
  int charged = 0;
  while (offered < cells || charged < bytes) begin
    int length = random_range(RNG_TEST, length_min, length_max);
    offer(make_packet(qid, iport, prio, length, FAULT_NONE));
    offered += cells_of_length(length);
    charged += length + CHARGE_OVERHEAD;
  end
endtask

// One packet every gap cycles to a queue
task automatic feed_paced(int qid, int iport, int prio, int length, int gap);
  while (!stop_traffic) begin
    offer(make_packet(qid, iport, prio, length, FAULT_NONE));
    wait_cycles(gap);
  end
endtask

// Largest excess, in bytes, of the charges of departures j to k-1 of a stream
// over the burst and the refill of F(k) - F(j) plus the egress variation,
// from the departure at from_cycle on. A node that passes n packets after
// the decision that closed it can exceed by n charges.
function automatic real stream_excess(int index, longint from_cycle, longint rate, int burst, int variation);
  longint origin = -1;
  longint charged = 0;
  longint lowest = 0;
  longint worst = -(longint'(1) << 62);
  for (int k = 0; k < stream_count[index]; k++) begin
    longint credit;
    if (stream_cycles[index][k] < from_cycle) continue;
    if (origin < 0) origin = stream_cycles[index][k];
    credit = (charged << 24) - rate * (stream_cycles[index][k] - origin);
    if (credit - lowest > worst) worst = credit - lowest;
    if (credit < lowest) lowest = credit;
    charged += stream_charges[index][k];
  end
  return real'(worst - (longint'(burst) << 24) - rate * variation) / real'(1 << 24);
endfunction

// Departures of a stream from a cycle on
function automatic int count_from(int index, longint from_cycle);
  int count = 0;
  for (int k = 0; k < stream_count[index]; k++) if (stream_cycles[index][k] >= from_cycle) count++;
  return count;
endfunction

// Port buckets (+lanes=port, the default) or class excess-rate buckets
// (+lanes=class) at 25, 50 and 100 Gb/s, on ports 0 to 2, closing under a
// backlog of 64-byte packets. A shaped port has two backlogged classes, and
// a shaped class shares its port with a class sent one packet every 16
// cycles. The burst is the largest charge plus 24 cycles of the rate, so
// that no refill is lost. Each node may pass at most +past packets after
// the decision that closes it and must hold its rate.
task automatic test_shape_lanes();
  real rates[3] = '{25.0e9, 50.0e9, 100.0e9};
  string target = "port";
  int window = 150000;
  int warmup = 5000;
  int past = 1;
  int variation = 4;
  longint codes[3];
  int bursts[3];
  longint start;

  void'($value$plusargs("lanes=%s", target));
  void'($value$plusargs("window=%d", window));
  void'($value$plusargs("past=%d", past));
  void'($value$plusargs("variation=%d", variation));
  enable_ports(16'h0007);
  for (int port = 0; port < 3; port++) begin
    codes[port] = gm_shape_rate_code(rates[port]);
    bursts[port] = 64 + CHARGE_OVERHEAD + int'((24 * codes[port] + (1 << 24) - 1) >> 24);
    if (target == "class") begin
      create_queue(260 + 2 * port, port, 4);
      create_queue(261 + 2 * port, port, 1);
      set_shaper(SHAPER_EIR, 0, port, 4, codes[port], bursts[port]);
      record_stream(port, port, 4);
    end else begin
      create_queue(260 + 2 * port, port, 4);
      create_queue(261 + 2 * port, port, 1);
      set_shaper(SHAPER_PORT, 0, port, 0, codes[port], bursts[port]);
      record_stream(port, port, -1);
    end
  end
  cmd_collect(0);

  for (int port = 0; port < 3; port++)
    fork
      automatic int node = port;
      feed_backlog(260 + 2 * node, node, 4, 64, 32);
      if (target == "class") feed_paced(261 + 2 * node, node + 3, 1, 64, 16);
      else feed_backlog(261 + 2 * node, node + 3, 1, 64, 32);
    join_none
  phase = $sformatf("%s buckets closing under a backlog", target);
  wait_cycles(warmup);
  start = cycle;
  wait_cycles(window);
  stop_traffic = 1'b1;
  wait fork;

  for (int port = 0; port < 3; port++) begin
    real rate = fitted_rate(port, start);
    real error = rate / gm_shape_rate_bps(codes[port]) - 1.0;
    real excess = stream_excess(port, start, codes[port], bursts[port], variation);
    measured($sformatf("%s bucket of port %0d at %.0f Gb/s, burst %0d bytes, 64-byte packets, %0d cycles: %.4f Gb/s, error %.4f %% (target 0.05 %%), worst excess over the bucket %.1f bytes or %.2f charges (bound %0d, with %0d cycles of egress variation)",
                       target, port, rates[port] / 1.0e9, bursts[port], window, rate / 1.0e9, 100.0 * error, excess,
                       excess / (64 + CHARGE_OVERHEAD), past, variation));
    if (stream_count[port] >= MAX_DEPARTURES) tb_error($sformatf("port %0d: departure record full", port));
    if (error > 0.0005 || error < -0.0005)
      tb_error($sformatf("%s bucket of port %0d sent %.4f Gb/s against %.4f", target, port, rate / 1.0e9,
                         gm_shape_rate_bps(codes[port]) / 1.0e9));
    if (excess > past * (64 + CHARGE_OVERHEAD))
      tb_error($sformatf("%s bucket of port %0d passed %.2f charges after closing, bound %0d", target, port,
                         excess / (64 + CHARGE_OVERHEAD), past));
  end
  for (int port = 0; port < 3; port++) stop_stream(port);
endtask

// Queues set unshaped at the end of a test must empty within the limit. A
// queue left stuck in a wait fails here rather than at the end-of-test drain,
// which would wait 400,000 cycles for it.
task automatic expect_drained(int queues[$], int limit);
  longint deadline = cycle + limit;
  bit full;
  do begin
    @(posedge clk);
    full = 1'b0;
    foreach (queues[index]) if (gm_queue_cells(queues[index]) > 0) full = 1'b1;
  end while (full && cycle < deadline);
  foreach (queues[index])
    if (gm_queue_cells(queues[index]) > 0)
      fail($sformatf("queue %0d still holds %0d cells %0d cycles after it was set unshaped", queues[index],
                     gm_queue_cells(queues[index]), limit));
endtask

// A queue shaped to 25 Gb/s beside an unshaped queue in one class, both with
// a quantum of 9,216 bytes and backlogged with 64-byte packets on a port that
// is always ready. The shaped queue gets far more than its rate from its
// share, so it must hold its rate. Its burst covers the charges plus the
// 290 cycles in which the other queue can spend a whole quantum, because a
// smaller burst would fill up and lose refill while the shaped queue waits
// its turn. The shaped queue is then set to 100 Gb/s, above its share of
// the port at 25 % ready, where its bucket stays open and the fairness
// check must hold for both.
task automatic test_shape_beside();
  localparam int PORT = 6;
  localparam int CLASS = 2;
  localparam int SHAPED = 220;
  localparam int OTHER = 221;
  int window = 200000;
  int fair_window = 60000;
  int warmup = 5000;
  longint code = gm_shape_rate_code(25.0e9);
  int burst;
  longint start;
  real rate;
  real error;
  longint shaped_bytes;
  longint other_bytes;
  longint start_packets;
  longint lost;

  void'($value$plusargs("window=%d", window));
  void'($value$plusargs("fair_window=%d", fair_window));
  burst = 64 + CHARGE_OVERHEAD + int'((290 * code + (1 << 24) - 1) >> 24);
  enable_ports(1 << PORT);
  create_queue(SHAPED, PORT, CLASS, MTU_BYTES);
  create_queue(OTHER, PORT, CLASS, MTU_BYTES);
  set_shaper(SHAPER_QUEUE, SHAPED, 0, 0, code, burst);
  cmd_collect(0);
  record_queue_stream(0, SHAPED);
  record_queue_stream(1, OTHER);

  fork
    feed_backlog(SHAPED, 0, CLASS, 64, 96);
    feed_backlog(OTHER, 1, CLASS, 64, 96);
    begin
      phase = "shaped queue beside a large quantum";
      wait_cycles(warmup);
      start = cycle;
      start_packets = class_packets[PORT][CLASS];
      wait_cycles(window);
      rate = fitted_rate(0, start);
      error = rate / gm_shape_rate_bps(code) - 1.0;
      lost = window / 2 - (class_packets[PORT][CLASS] - start_packets);
      measured($sformatf("queue shaped to 25 Gb/s with a burst of %0d bytes beside an unshaped queue, quanta 9,216, %0d cycles: %.4f Gb/s, error %.4f %% (target 0.05 %%), the unshaped queue %.2f Gb/s, %0d of the class's %0d picks sent nothing against %0d shaped departures",
                         burst, window, rate / 1.0e9, 100.0 * error, fitted_rate(1, start) / 1.0e9, lost, window / 2,
                         count_from(0, start)));
      if (error > 0.0005 || error < -0.0005)
        tb_error($sformatf("queue %0d shaped to 25 Gb/s sent %.4f Gb/s", SHAPED, rate / 1.0e9));
      // A backlogged class is picked every second cycle, and a pick that
      // meets the shaped queue's closed bucket sends nothing at most once
      // per closing
      if (lost > count_from(0, start) + 20)
        tb_error($sformatf("the class sent nothing at %0d of its picks, more than the %0d closings of the shaped queue",
                           lost, count_from(0, start)));
      stop_stream(0);
      stop_stream(1);

      phase = "fairness beside a large quantum";
      set_ready(PORT, READY_DUTY, 250);
      set_shaper(SHAPER_QUEUE, SHAPED, 0, 0, gm_shape_rate_code(100.0e9), burst);
      cmd_collect(0);
      wait_cycles(warmup);
      gm_fair_begin(cycle);
      gm_fair_add(SHAPED);
      gm_fair_add(OTHER);
      shaped_bytes = queue_bytes[SHAPED];
      other_bytes = queue_bytes[OTHER];
      wait_cycles(fair_window);
      if (gm_fair_check(cycle) != 0) tb_error("fairness check failed beside the large quantum");
      measured($sformatf("%0d cycles at 25 %% ready with the shaped queue at 100 Gb/s: %.2f and %.2f quanta served (bound a difference of 3 plus one MTU each)",
                         fair_window, real'(queue_bytes[SHAPED] - shaped_bytes) / MTU_BYTES,
                         real'(queue_bytes[OTHER] - other_bytes) / MTU_BYTES));
      stop_traffic = 1'b1;
    end
  join
  set_shaper(SHAPER_QUEUE, SHAPED, 0, 0, 0, 0, 1'b0);
  cmd_collect(0);
  expect_drained('{SHAPED, OTHER}, 20000);
endtask

// Settings of a followed queue's bucket, each from the cycle at which its
// command was seen complete. Departures up to settle cycles after it may
// still come from decisions made before. A flush or move keeps the bucket,
// a setting starts a new one.
typedef struct {
  longint start;
  longint rate;
  int burst;
  int settle;
  int first_bound;
  bit same_bucket;
  bit timed;
  string what;
} shape_epoch_t;

shape_epoch_t shape_epochs[STREAMS][$];

function automatic void add_epoch(int index, string what, longint rate, int burst, int settle, int first_bound,
                                  bit same_bucket, bit timed);
  shape_epoch_t epoch;
  epoch.start = cycle;
  epoch.rate = rate;
  epoch.burst = burst;
  epoch.settle = settle;
  epoch.first_bound = first_bound;
  epoch.same_bucket = same_bucket;
  epoch.timed = timed;
  epoch.what = what;
  shape_epochs[index].push_back(epoch);
endfunction

// Cycles from a charge to the opening of a bucket of one 64-byte charge
function automatic int charge_wait(longint rate);
  return int'(gm_shape_wait(-(longint'(64 + CHARGE_OVERHEAD) << 24), rate));
endfunction

// Checks a followed queue's departures against its settings. Within one
// bucket, the charges of departures j to k-1 exceed the refill of
// F(k) - F(j) plus the egress variation by at most the burst (no
// over-service, and no queue returned twice). Where the bucket spaces the
// departures (timed, a burst of one charge, the queue backlogged), the
// refill exceeds the charges by at most nine cycles plus the variation,
// because each decision comes at most 8 cycles after its bucket opens at a
// level below one cycle of refill. The first departure after each command
// must come within its bound.
function automatic string worst_text(real worst);
  return worst < -1.0e8 ? "none" : $sformatf("%.1f", worst);
endfunction

function automatic int check_epochs(int index, int variation, output longint worst_first, output real worst_over,
                                    output real worst_behind);
  int errors = 0;
  int epoch = -1;
  bit over_on = 1'b0;
  bit behind_on = 1'b0;
  longint over_origin, over_charged, lowest;
  longint behind_origin, behind_charged, highest;

  worst_first = 0;
  worst_over = -1.0e9;
  worst_behind = -1.0e9;
  for (int k = 0; k < stream_count[index]; k++) begin
    longint at = stream_cycles[index][k];
    shape_epoch_t current;
    bit settling;

    while (epoch + 1 < shape_epochs[index].size() && shape_epochs[index][epoch + 1].start < at) begin
      epoch++;
      current = shape_epochs[index][epoch];
      if (at - current.start > worst_first && current.first_bound > 0) worst_first = at - current.start;
      if (current.first_bound > 0 && at - current.start > current.first_bound && errors++ < 10)
        tb_error($sformatf("queue stream %0d: first departure %0d cycles after the %0s at cycle %0d, bound %0d",
                           index, at - current.start, current.what, current.start, current.first_bound));
      if (!current.same_bucket) over_on = 1'b0;
      behind_on = 1'b0;
    end
    if (epoch < 0) continue;
    current = shape_epochs[index][epoch];
    settling = at <= current.start + current.settle;

    if (current.same_bucket || !settling) begin
      longint credit;
      if (!over_on) begin
        over_on = 1'b1;
        over_origin = at;
        over_charged = 0;
        lowest = 0;
      end
      credit = (over_charged << 24) - current.rate * (at - over_origin);
      if (real'(credit - lowest - current.rate * variation) / real'(1 << 24) - current.burst > worst_over)
        worst_over = real'(credit - lowest - current.rate * variation) / real'(1 << 24) - current.burst;
      if (credit - lowest > (longint'(current.burst) << 24) + current.rate * variation && errors++ < 10)
        tb_error($sformatf("queue stream %0d: departure at cycle %0d exceeds the bucket by %.1f bytes after the %0s at cycle %0d",
                           index, at, real'(credit - lowest - current.rate * variation) / real'(1 << 24) - current.burst,
                           current.what, current.start));
      if (credit < lowest) lowest = credit;
      over_charged += stream_charges[index][k];
    end

    if (current.timed && !settling) begin
      longint credit;
      if (!behind_on) begin
        behind_on = 1'b1;
        behind_origin = at;
        behind_charged = 0;
        highest = 0;
      end
      credit = (behind_charged << 24) - current.rate * (at - behind_origin);
      if (real'(highest - credit) / current.rate - 9 - variation > worst_behind)
        worst_behind = real'(highest - credit) / current.rate - 9 - variation;
      if (highest - credit > current.rate * (9 + variation) && errors++ < 10)
        tb_error($sformatf("queue stream %0d: departure at cycle %0d is %.1f cycles behind its bucket after the %0s at cycle %0d",
                           index, at, real'(highest - credit) / current.rate - 9 - variation, current.what,
                           current.start));
      if (credit > highest) highest = credit;
      behind_charged += stream_charges[index][k];
    end
  end

  for (int later = epoch + 1; later < shape_epochs[index].size(); later++)
    if (shape_epochs[index][later].first_bound > 0 && errors++ < 10)
      tb_error($sformatf("queue stream %0d: no departure after the %0s at cycle %0d", index,
                         shape_epochs[index][later].what, shape_epochs[index][later].start));
  return errors;
endfunction

// Waits for count more departures of a stream, at most limit cycles
task automatic wait_departures(int index, int count, int limit);
  int target = stream_count[index] + count;
  longint deadline = cycle + limit;
  while (stream_count[index] < target && cycle < deadline) @(posedge clk);
endtask

// SET_SHAPER of a backlogged queue up and down in rate, each pushed a random
// part of a wait after a departure, so that the command completes while the
// queue is held, in flight or in the wheel. Then a 1 Mb/s queue that has sent
// a jumbo packet, whose bucket would open 31 M cycles later, is set to
// 10 Gb/s. Every setting fills the bucket at its completion, and departures
// must follow it from then on.
task automatic test_shape_set();
  localparam int QID = 240;
  localparam int JUMBO_QID = 241;
  localparam int CLASS = 2;
  int ports[2] = '{9, 10};
  real rates[9] = '{25.0e9, 50.0e9, 10.0e9, 100.0e9, 1.0e9, 25.0e9, 100.0e6, 50.0e9, 5.0e9};
  int rounds = 2;
  int settle = 40;
  int first_bound = 100;
  int variation = 4;
  longint code = gm_shape_rate_code(25.0e9);
  longint slow = gm_shape_rate_code(1.0e6);
  longint worst_first;
  real worst_over;
  real worst_behind;

  void'($value$plusargs("rounds=%d", rounds));
  void'($value$plusargs("settle=%d", settle));
  void'($value$plusargs("first_bound=%d", first_bound));
  enable_ports(1 << ports[0] | 1 << ports[1]);
  create_queue(QID, ports[0], CLASS);
  set_shaper(SHAPER_QUEUE, QID, 0, 0, code, 64 + CHARGE_OVERHEAD);
  create_queue(JUMBO_QID, ports[1], CLASS);
  set_shaper(SHAPER_QUEUE, JUMBO_QID, 0, 0, slow, 64 + CHARGE_OVERHEAD);
  cmd_collect(0);
  for (int index = 0; index < 2; index++) begin
    shape_epochs[index].delete();
    record_queue_stream(index, index ? JUMBO_QID : QID);
  end
  // The queues fill after their creation, so lag is checked from 300 cycles
  // on, and the bucket from the first departure
  add_epoch(0, "creation", code, 64 + CHARGE_OVERHEAD, 300, 0, 1'b1, 1'b1);
  add_epoch(1, "creation", slow, 64 + CHARGE_OVERHEAD, 300, 0, 1'b1, 1'b0);

  fork
    feed_backlog(QID, 0, CLASS, 64, 16);
    begin
      feed_hold[JUMBO_QID] = 1'b1;
      offer(make_packet(JUMBO_QID, 1, CLASS, MTU_BYTES, FAULT_NONE));
      feed_hold[JUMBO_QID] = 1'b0;
      feed_backlog(JUMBO_QID, 1, CLASS, 64, 80);
    end
    begin
      phase = "settings while held, in flight and in the wheel";
      for (int round = 0; round < rounds; round++)
        foreach (rates[index]) begin
          longint next = gm_shape_rate_code(rates[index]);
          int burst = 64 + CHARGE_OVERHEAD;
          // The last setting of a round also has a burst of many charges
          if (index == $size(rates) - 1) burst = 2000;
          wait_departures(0, 1, 4000);
          wait_cycles(random_range(RNG_TEST, 0, charge_wait(code) < 3000 ? charge_wait(code) : 3000));
          set_shaper(SHAPER_QUEUE, QID, 0, 0, next, burst);
          cmd_collect(0);
          add_epoch(0, $sformatf("setting to %.1f Gb/s", rates[index] / 1.0e9), next, burst, settle, first_bound,
                    1'b0, burst == 64 + CHARGE_OVERHEAD);
          code = next;
          wait_departures(0, 12, 12000);
        end
      stop_stream(0);

      phase = "10 Gb/s after a jumbo packet at 1 Mb/s";
      wait_departures(1, 1, 20000);
      code = gm_shape_rate_code(10.0e9);
      set_shaper(SHAPER_QUEUE, JUMBO_QID, 0, 0, code, 64 + CHARGE_OVERHEAD);
      cmd_collect(0);
      add_epoch(1, "setting to 10 Gb/s", code, 64 + CHARGE_OVERHEAD, settle, first_bound, 1'b0, 1'b1);
      wait_departures(1, 20, 5000);
      stop_stream(1);
      stop_traffic = 1'b1;
    end
  join

  for (int index = 0; index < 2; index++) begin
    void'(check_epochs(index, variation, worst_first, worst_over, worst_behind));
    measured($sformatf("%0s: %0d settings, %0d departures, first departure at most %0d cycles after a completion (bound %0d), worst excess over the bucket %0s bytes (bound 0), worst lag %0s cycles beyond the bound (bound 0)",
                       index ? "1 Mb/s queue after a jumbo packet" : "backlogged queue", shape_epochs[index].size() - 1,
                       stream_count[index], worst_first, first_bound, worst_text(worst_over), worst_text(worst_behind)));
  end
  set_shaper(SHAPER_QUEUE, QID, 0, 0, 0, 0, 1'b0);
  set_shaper(SHAPER_QUEUE, JUMBO_QID, 0, 0, 0, 0, 1'b0);
  cmd_collect(0);
  expect_drained('{QID, JUMBO_QID}, 20000);
endtask

// Flush, move and delete of shaped queues while they wait: one at 25 Gb/s
// (held or in flight) and one at 1 Gb/s (in the wheel), each command pushed
// a random part of a wait after a departure. Moves and flushes keep the
// bucket. A deleted queue is created again and set again, and must not come
// back from its old wait as well.
task automatic test_shape_wait_cmds();
  int queues[2] = '{250, 251};
  real rates[2] = '{25.0e9, 1.0e9};
  int homes[2] = '{12, 13};
  int aways[2] = '{14, 15};
  int rounds = 8;
  int settle = 40;
  int flush_settle = 300;
  int variation = 4;
  longint codes[2];
  int at_home[2] = '{1, 1};
  longint worst_first;
  real worst_over;
  real worst_behind;

  require_cmds();
  void'($value$plusargs("rounds=%d", rounds));
  void'($value$plusargs("settle=%d", settle));
  enable_ports(16'hF000);
  for (int index = 0; index < 2; index++) begin
    codes[index] = gm_shape_rate_code(rates[index]);
    create_queue(queues[index], homes[index], 1);
    set_shaper(SHAPER_QUEUE, queues[index], 0, 0, codes[index], 64 + CHARGE_OVERHEAD);
  end
  cmd_collect(0);
  for (int index = 0; index < 2; index++) begin
    shape_epochs[index].delete();
    record_queue_stream(index, queues[index]);
    add_epoch(index, "creation", codes[index], 64 + CHARGE_OVERHEAD, flush_settle, 0, 1'b1, 1'b1);
  end

  fork
    feed_backlog(queues[0], 0, 1, 64, 8);
    feed_backlog(queues[1], 1, 1, 64, 8);
    begin
      for (int round = 0; round < 3 * rounds; round++)
        for (int index = 0; index < 2; index++) begin
          int qid = queues[index];
          int wait_max = charge_wait(codes[index]);
          wait_departures(index, 2, 4000);
          wait_cycles(random_range(RNG_TEST, 0, wait_max));
          case (round % 3)
            0: begin
              phase = "moves of waiting queues";
              at_home[index] = !at_home[index];
              move_queue(qid, at_home[index] ? homes[index] : aways[index], 1);
              cmd_collect(0);
              add_epoch(index, "move", codes[index], 64 + CHARGE_OVERHEAD, settle, wait_max + settle + 60, 1'b1,
                        1'b1);
            end
            1: begin
              phase = "flushes of waiting queues";
              flush_queue(qid);
              cmd_collect(0);
              add_epoch(index, "flush", codes[index], 64 + CHARGE_OVERHEAD, flush_settle,
                        wait_max + flush_settle, 1'b1, 1'b1);
            end
            default: begin
              phase = "deletes of waiting queues";
              feed_hold[qid] = 1'b1;
              delete_queue(qid);
              cmd_collect(0);
              create_queue(qid, at_home[index] ? homes[index] : aways[index], 1);
              set_shaper(SHAPER_QUEUE, qid, 0, 0, codes[index], 64 + CHARGE_OVERHEAD);
              cmd_collect(0);
              feed_hold[qid] = 1'b0;
              add_epoch(index, "delete and create", codes[index], 64 + CHARGE_OVERHEAD, flush_settle,
                        flush_settle, 1'b0, 1'b1);
            end
          endcase
        end
      wait_departures(0, 4, 2000);
      wait_departures(1, 4, 2000);
      stop_stream(0);
      stop_stream(1);
      stop_traffic = 1'b1;
    end
  join

  for (int index = 0; index < 2; index++) begin
    void'(check_epochs(index, variation, worst_first, worst_over, worst_behind));
    measured($sformatf("queue %0d at %.0f Mb/s, %0d moves, flushes and deletes while it waits: %0d departures, first departure at most %0d cycles after a command, worst excess over the bucket %0s bytes (bound 0), worst lag %0s cycles beyond the bound (bound 0)",
                       queues[index], rates[index] / 1.0e6, shape_epochs[index].size() - 1, stream_count[index],
                       worst_first, worst_text(worst_over), worst_text(worst_behind)));
    set_shaper(SHAPER_QUEUE, queues[index], 0, 0, 0, 0, 1'b0);
  end
  cmd_collect(0);
  expect_drained('{queues[0], queues[1]}, 20000);
endtask

// Two settings within one wait of a 100 Mb/s queue (burst of one charge,
// 2,856 cycles per 64-byte charge). The first meets the queue in the wheel
// and brings it back at once, so it sends one packet and is filed again
// while its older entry still waits. The second comes before that older
// entry returns and is held until the wheel drops it, at its migration or
// at the latest when it returns, so the queue comes back within one wait of
// the old rate after the completion. Every
// setting starts a new bucket that the departures must keep to, and a queue
// served from both entries would exceed it or fall behind.
task automatic test_shape_set_twice();
  localparam int QID = 245;
  localparam int PORT = 7;
  localparam int CLASS = 4;
  real second_rates[2] = '{1.0e9, 100.0e6};
  int rounds = 4;
  int settle = 40;
  int first_bound = 100;
  int variation = 4;
  longint slow = gm_shape_rate_code(100.0e6);
  int wait_slow = charge_wait(slow);
  longint worst_first;
  real worst_over;
  real worst_behind;
  longint first_after[2] = '{0, 0};

  void'($value$plusargs("rounds=%d", rounds));
  enable_ports(1 << PORT);
  create_queue(QID, PORT, CLASS);
  set_shaper(SHAPER_QUEUE, QID, 0, 0, slow, 64 + CHARGE_OVERHEAD);
  cmd_collect(0);
  shape_epochs[0].delete();
  record_queue_stream(0, QID);
  add_epoch(0, "creation", slow, 64 + CHARGE_OVERHEAD, 300, 0, 1'b1, 1'b1);

  fork
    feed_backlog(QID, PORT, CLASS, 64, 8);
    begin
      for (int round = 0; round < rounds; round++) begin
        longint second = gm_shape_rate_code(second_rates[round % 2]);
        longint departed;
        int count;

        // The second departure comes after any older entry of the last
        // setting has returned
        phase = "a setting that brings a waiting queue back";
        wait_departures(0, 2, 3 * wait_slow);
        departed = cycle;
        wait_cycles(random_range(RNG_TEST, 50, 500));
        count = stream_count[0];
        set_shaper(SHAPER_QUEUE, QID, 0, 0, slow, 64 + CHARGE_OVERHEAD);
        cmd_collect(0);
        add_epoch(0, "first setting", slow, 64 + CHARGE_OVERHEAD, settle, first_bound, 1'b0, 1'b1);
        wait_departures(0, 1, first_bound);
        if (stream_count[0] > count && stream_cycles[0][stream_count[0] - 1] - shape_epochs[0][$].start > first_after[0])
          first_after[0] = stream_cycles[0][stream_count[0] - 1] - shape_epochs[0][$].start;

        phase = "a setting while the older entry waits";
        wait_cycles(random_range(RNG_TEST, 50, 500));
        count = stream_count[0];
        set_shaper(SHAPER_QUEUE, QID, 0, 0, second, 64 + CHARGE_OVERHEAD);
        cmd_collect(0);
        if (cycle > departed + wait_slow - 100)
          tb_error($sformatf("the second setting completed at cycle %0d, too late for the older entry of the wait from cycle %0d",
                             cycle, departed));
        add_epoch(0, "second setting", second, 64 + CHARGE_OVERHEAD, settle, wait_slow + first_bound, 1'b0, 1'b1);
        wait_departures(0, 1, wait_slow + first_bound);
        if (stream_count[0] > count && stream_cycles[0][stream_count[0] - 1] - shape_epochs[0][$].start > first_after[1])
          first_after[1] = stream_cycles[0][stream_count[0] - 1] - shape_epochs[0][$].start;
        wait_departures(0, 3, 4 * wait_slow);

        if (second != slow) begin
          phase = "back to 100 Mb/s";
          set_shaper(SHAPER_QUEUE, QID, 0, 0, slow, 64 + CHARGE_OVERHEAD);
          cmd_collect(0);
          add_epoch(0, "setting back", slow, 64 + CHARGE_OVERHEAD, settle, first_bound, 1'b0, 1'b1);
        end
      end
      wait_departures(0, 2, 3 * wait_slow);
      stop_stream(0);
      stop_traffic = 1'b1;
    end
  join

  void'(check_epochs(0, variation, worst_first, worst_over, worst_behind));
  measured($sformatf("%0d rounds of two settings within one wait of %0d cycles: %0d departures, first departure %0d cycles after a setting that meets the queue in the wheel (bound %0d) and %0d after one that meets it while its older entry waits (bound %0d), worst excess over the bucket %0s bytes (bound 0), worst lag %0s cycles beyond the bound (bound 0)",
                     rounds, wait_slow, stream_count[0], first_after[0], first_bound, first_after[1],
                     wait_slow + first_bound, worst_text(worst_over), worst_text(worst_behind)));
  set_shaper(SHAPER_QUEUE, QID, 0, 0, 0, 0, 1'b0);
  cmd_collect(0);
  expect_drained('{QID}, 20000);
endtask

// Two, three and four settings of a 1 Mb/s queue within the wait of 31 M
// cycles that follows a jumbo packet, a few hundred cycles apart. The first
// brings the queue back at once and leaves the jumbo packet's entry stale in
// the wheel. The queue sends its burst and waits again, and each later
// setting is held until the wheel drops the stale entry at its next
// migration. The first departure after every setting must come within the
// hold bound, and the departures must keep to the bucket of the setting in
// force, which a queue returned twice would exceed. Each round ends with the
// queue unshaped and drained, and a wait for its last stale entry to go.
task automatic test_shape_set_many();
  localparam int QID = 247;
  localparam int PORT = 8;
  localparam int CLASS = 3;
  localparam int BURST = 64 + CHARGE_OVERHEAD;
  // One level-one span of the wheel and two windows, then the rejoin and
  // the way to the egress
  localparam int HOLD_BOUND = 65536 + 512 + 100;
  real rates[4] = '{1.0e6, 2.0e6, 1.0e6, 5.0e6};
  int settle = 40;
  int first_bound = 100;
  int variation = 4;
  int clear_wait = 70000;
  longint slow = gm_shape_rate_code(1.0e6);
  longint worst_at_once = 0;
  longint worst_held = 0;
  longint worst_first;
  real worst_over;
  real worst_behind;
  real round_over;
  real round_behind;
  int departures = 0;
  int held_settings = 0;

  void'($value$plusargs("clear_wait=%d", clear_wait));
  enable_ports(1 << PORT);
  create_queue(QID, PORT, CLASS);
  cmd_collect(0);
  worst_over = -1.0e9;
  worst_behind = -1.0e9;

  for (int settings = 2; settings <= 4; settings++) begin
    longint done_at[4];
    int count;

    phase = $sformatf("a jumbo packet at 1 Mb/s before %0d settings", settings);
    shape_epochs[0].delete();
    record_queue_stream(0, QID);
    set_shaper(SHAPER_QUEUE, QID, 0, 0, slow, BURST);
    cmd_collect(0);
    add_epoch(0, "1 Mb/s setting", slow, BURST, settle, 0, 1'b1, 1'b0);
    offer(make_packet(QID, 0, CLASS, MTU_BYTES, FAULT_NONE));
    for (int index = 0; index < 12; index++) offer(make_packet(QID, 0, CLASS, 64, FAULT_NONE));
    wait_departures(0, 1, 20000);
    if (stream_count[0] != 1) tb_error("the jumbo packet did not leave");

    phase = $sformatf("%0d settings within the wait", settings);
    for (int index = 0; index < settings; index++) begin
      longint code = gm_shape_rate_code(rates[index]);
      wait_cycles(random_range(RNG_TEST, 200, 500));
      set_shaper(SHAPER_QUEUE, QID, 0, 0, code, BURST);
      cmd_collect(0);
      done_at[index] = cycle;
      add_epoch(0, index == 0 ? "setting in the wait" : "setting held behind the stale entry", code, BURST,
                settle, index == 0 ? first_bound : HOLD_BOUND, 1'b0, 1'b1);
    end

    // Two departures from the full bucket of the last setting
    count = stream_count[0];
    wait_departures(0, 1, HOLD_BOUND + 1000);
    wait_departures(0, 1, 1000);
    if (stream_count[0] < count + 2) tb_error("the last setting sent no burst");
    for (int index = 0; index < settings; index++)
      for (int k = 1; k < stream_count[0]; k++)
        if (stream_cycles[0][k] > done_at[index]) begin
          if (index == 0 && stream_cycles[0][k] - done_at[index] > worst_at_once)
            worst_at_once = stream_cycles[0][k] - done_at[index];
          if (index > 0 && stream_cycles[0][k] - done_at[index] > worst_held)
            worst_held = stream_cycles[0][k] - done_at[index];
          break;
        end
    held_settings += settings - 1;
    void'(check_epochs(0, variation, worst_first, round_over, round_behind));
    if (round_over > worst_over) worst_over = round_over;
    if (round_behind > worst_behind) worst_behind = round_behind;
    departures += stream_count[0];
    stop_stream(0);

    phase = "unshaped and drained";
    set_shaper(SHAPER_QUEUE, QID, 0, 0, 0, 0, 1'b0);
    cmd_collect(0);
    expect_drained('{QID}, HOLD_BOUND + 2000);
    wait_cycles(clear_wait);
  end

  measured($sformatf("rounds of 2, 3 and 4 settings within one wait of a 1 Mb/s queue after a jumbo packet: %0d departures, first departure at most %0d cycles after a setting that brings the queue back (bound %0d) and %0d after each of %0d held settings (bound %0d), worst excess over the bucket %0s bytes (bound 0), worst lag %0s cycles beyond the bound (bound 0)",
                     departures, worst_at_once, first_bound, worst_held, held_settings, HOLD_BOUND,
                     worst_text(worst_over), worst_text(worst_behind)));
endtask

// Decisions lost to voided picks. Unshaped 64-byte traffic on ports 0 to 14
// keeps the scheduler at one decision per cycle from a backlog, beside a
// queue on port 15 shaped to 25 Gb/s with a burst of one charge. A voided
// pick takes a decision and sends nothing, so it shows as a packet missing
// at the egress against a run without the shaped queue. With 64-byte
// packets the open cycle is foreseen exactly and no pick may be voided.
// With 128-byte packets (one beat as well) the foreseen cycle is early, and
// each closing may cost one voided pick.
task automatic test_shape_voids();
  localparam int SHAPED_QID = 440;
  localparam int SHAPED_PORT = 15;
  int window = 4000;
  int tolerance = 20;
  int lengths[3] = '{0, 64, 128};
  longint code = gm_shape_rate_code(25.0e9);
  int unshaped[$];
  real rates[3];
  real lost[3];
  int closings[3];

  void'($value$plusargs("window=%d", window));
  void'($value$plusargs("tolerance=%d", tolerance));
  enable_ports('1);
  for (int port = 0; port < SHAPED_PORT; port++)
    for (int cls = 0; cls < 2; cls++) begin
      create_queue(400 + 2 * port + cls, port, cls);
      unshaped.push_back(400 + 2 * port + cls);
    end
  create_queue(SHAPED_QID, SHAPED_PORT, 0);
  cmd_collect(0);

  for (int run = 0; run < 3; run++) begin
    int length = lengths[run];
    if (length > 0) begin
      set_shaper(SHAPER_QUEUE, SHAPED_QID, 0, 0, code, length + CHARGE_OVERHEAD);
      cmd_collect(0);
    end
    stop_traffic = 1'b0;
    record_queue_stream(0, SHAPED_QID);
    fork
      begin
        while (!stop_traffic)
          if (length > 0 && gm_queue_cells(SHAPED_QID) < 16)
            offer(make_packet(SHAPED_QID, SHAPED_PORT, 0, length, FAULT_NONE));
          else
            offer(make_packet(unshaped[random_range(RNG_TEST, 0, unshaped.size() - 1)],
                              random_range(RNG_TEST, 0, SHAPED_PORT - 1), 0, 64, FAULT_NONE));
      end
      begin
        int count;
        phase = length > 0 ? $sformatf("shaped queue of %0d-byte packets beside a backlog", length)
                           : "backlog alone";
        set_ready_all(READY_NEVER);
        wait_cycles(1500);
        set_ready_all(READY_ALWAYS);
        wait_cycles(200);
        count = stream_count[0];
        measure_rates(window, rates);
        closings[run] = stream_count[0] - count;
        lost[run] = window * (1.0 - rates[2]);
        stop_traffic = 1'b1;
      end
    join
    stop_stream(0);
    wait_drained();
  end

  measured($sformatf("%0d cycles at one decision per cycle: %.0f packets short of one per cycle alone, %.0f beside a 25 Gb/s queue of 64-byte packets (%0d closings, bound %.0f), %.0f beside it with 128-byte packets (%0d closings, bound %.0f)",
                     window, lost[0], lost[1], closings[1], lost[0] + tolerance, lost[2], closings[2],
                     lost[0] + closings[2] + tolerance));
  if (closings[1] < window / 20 || closings[2] < window / 30)
    tb_error($sformatf("the shaped queue sent %0d and %0d packets, too few to measure", closings[1], closings[2]));
  if (lost[1] > lost[0] + tolerance)
    tb_error($sformatf("%.0f decisions lost beside 64-byte packets, whose open cycles are foreseen exactly",
                       lost[1] - lost[0]));
  if (lost[2] > lost[0] + closings[2] + tolerance)
    tb_error($sformatf("%.0f decisions lost beside %0d closings of 128-byte packets, more than one per closing",
                       lost[2] - lost[0], closings[2]));
  set_shaper(SHAPER_QUEUE, SHAPED_QID, 0, 0, 0, 0, 1'b0);
  cmd_collect(0);
endtask

// Shaped queues waiting in the wheel when a reset comes, a packet offered in
// the first cycle after the reset, then the same queue numbers created and
// shaped again. A queue coming back from a wait of before the reset would
// leave ahead of its ideal times. After the reset two unshaped queues send on
// other ports, so the shaped ones have the burst and the lateness that
// allow for the port round robin.
task automatic test_shape_reset();
  int queues[4] = '{230, 231, 232, 233};
  real rates[4] = '{100.0e6, 1.0e9, 10.0e9, 25.0e9};
  int window = 30000;
  int variation = 4;
  int round_robin = 16;
  int bursts[4];
  int data;
  longint last_not_done = -1;
  longint unshaped_bytes[2];

  void'($value$plusargs("window=%d", window));
  enable_ports(16'h0F00);
  for (int index = 0; index < 4; index++) begin
    create_queue(queues[index], 8 + index, 3);
    set_shaper(SHAPER_QUEUE, queues[index], 0, 0, gm_shape_rate_code(rates[index]), 64 + CHARGE_OVERHEAD);
  end
  cmd_collect(0);

  fork
    feed_backlog(queues[0], 0, 3, 64, 8);
    feed_backlog(queues[1], 1, 3, 64, 8);
    feed_backlog(queues[2], 2, 3, 64, 8);
    feed_backlog(queues[3], 3, 3, 64, 8);
    begin
      phase = "shaped queues before the reset";
      wait_cycles(random_range(RNG_TEST, 6000, 9000));
      stop_traffic = 1'b1;
      reset_request = random_range(RNG_TEST, 3, 20);
      measured($sformatf("reset for %0d cycles at cycle %0d with %0d packets outstanding", reset_request - 1, cycle,
                         gm_outstanding()));
      send_queue.delete();
      send_queue.push_back(make_packet(234, 4, 3, 64, FAULT_NONE));
      @(reset_released);
      note_counter_base();
      cmd_outstanding = 0;
      cmd_arg0_value = 0;
      cmd_arg1_value = 0;
      for (int qid = 0; qid < MAX_QUEUES; qid++) begin
        queue_port[qid] = -1;
        queue_class[qid] = -1;
      end
      ingress_first_accept = -1;
      phase = "initialization after reset";
      reg_write(REG_CTRL, 1);
    end
  join

  if (valid_after_reset !== 1'b1) tb_error("no ingress beat offered in the first cycle after reset");
  do begin
    reg_read(REG_STATUS, data);
    if (!data[0]) last_not_done = cycle;
  end while (!data[0]);
  while (ingress_first_accept < 0 && cycle < last_not_done + 2000) @(posedge clk);
  if (ingress_first_accept < 0) tb_error("the packet of the first cycle after reset was never taken");
  else if (ingress_first_accept <= last_not_done - 1)
    tb_error($sformatf("ingress took a beat at cycle %0d, before STATUS showed initialization done",
                       ingress_first_accept));
  measured($sformatf("initialization ended within %0d cycles of reset, the first packet taken at cycle %0d",
                     cycle - reset_end_cycle, ingress_first_accept));

  phase = "shaped queues after the reset";
  stop_traffic = 1'b0;
  enable_ports(16'h0F00);
  for (int index = 0; index < 4; index++) begin
    longint code = gm_shape_rate_code(rates[index]);
    bursts[index] = 64 + CHARGE_OVERHEAD + int'((round_robin * code + (1 << 24) - 1) >> 24);
    create_queue(queues[index], 8 + index, 3);
    if (index >= 2) set_shaper(SHAPER_QUEUE, queues[index], 0, 0, code, bursts[index]);
  end
  cmd_collect(0);
  for (int index = 0; index < 2; index++) unshaped_bytes[index] = queue_bytes[queues[index]];
  for (int index = 2; index < 4; index++) begin
    gm_shape_track(queues[index], gm_shape_rate_code(rates[index]), bursts[index], CHARGE_OVERHEAD,
                   longint'(bursts[index]) << 24, variation);
    gm_shape_allow_late(queues[index], round_robin);
  end

  // The shaped queues get their backlog ahead of the unshaped ones, whose
  // feeds would otherwise take most of the ingress
  prefill_queue(queues[2], 2, 3, 64, 64, 8);
  prefill_queue(queues[3], 3, 3, 64, 64, 8);
  fork
    feed_backlog(queues[0], 0, 3, 64, 8);
    feed_backlog(queues[1], 1, 3, 64, 8);
    feed_backlog(queues[2], 2, 3, 64, 8);
    feed_backlog(queues[3], 3, 3, 64, 8);
    begin
      wait_cycles(window);
      stop_traffic = 1'b1;
    end
  join
  for (int index = 2; index < 4; index++) begin
    measured($sformatf("queue %0d at %.0f Gb/s after the reset, burst %0d bytes: %0d departures, %0d to %0d cycles from the ideal (target 8 late plus %0d of round robin, plus %0d either way for the egress)",
                       queues[index], rates[index] / 1.0e9, bursts[index], gm_shape_departures(queues[index]),
                       gm_shape_worst(queues[index], 0), gm_shape_worst(queues[index], 1), round_robin, variation));
    if (gm_shape_departures(queues[index]) < 100)
      tb_error($sformatf("queue %0d sent %0d packets after the reset", queues[index],
                         gm_shape_departures(queues[index])));
    gm_shape_untrack(queues[index]);
  end
  measured($sformatf("unshaped queues %0d and %0d sent %0d and %0d bytes after the reset", queues[0], queues[1],
                     queue_bytes[queues[0]] - unshaped_bytes[0], queue_bytes[queues[1]] - unshaped_bytes[1]));
endtask


// Meetings of one watched queue in the activation path. The scheduler takes
// its activations and moves, the queue manager its flush markers and the
// scheduler its delete, and the queue comes back from the wheel (kind 0) or
// from flight (kind 1). Each such event within 8 cycles of a return is
// counted by its offset from the return.
localparam int MEET_SPAN = 8;
localparam int MEET_ACTIVATION = 0;
localparam int MEET_MOVE = 1;
localparam int MEET_FLUSH = 2;
localparam int MEET_DELETE = 3;
int meet_qid = -1;
longint meet_return_at[2];
longint meet_return_log[2][$];
longint meet_event_at[4];
int meet_seen[2][4][2*MEET_SPAN+1];
longint meet_returns[2];
longint meet_events[4];
longint meet_move_behind;
longint meet_merges[3];
bit meet_delete_prev;

function automatic void meet_clear();
  for (int kind = 0; kind < 2; kind++) begin
    meet_return_at[kind] = -1000;
    meet_return_log[kind].delete();
    meet_returns[kind] = 0;
    for (int event_kind = 0; event_kind < 4; event_kind++)
      for (int offset = 0; offset <= 2 * MEET_SPAN; offset++) meet_seen[kind][event_kind][offset] = 0;
  end
  for (int event_kind = 0; event_kind < 4; event_kind++) begin
    meet_event_at[event_kind] = -1000;
    meet_events[event_kind] = 0;
  end
  meet_move_behind = 0;
  foreach (meet_merges[stage]) meet_merges[stage] = 0;
endfunction

function automatic void meet_return(int kind);
  meet_return_at[kind] = cycle;
  meet_return_log[kind].push_back(cycle);
  meet_returns[kind]++;
  for (int event_kind = 0; event_kind < 4; event_kind++)
    if (cycle - meet_event_at[event_kind] >= 1 && cycle - meet_event_at[event_kind] <= MEET_SPAN)
      meet_seen[kind][event_kind][MEET_SPAN-int'(cycle-meet_event_at[event_kind])]++;
endfunction

function automatic void meet_event(int event_kind);
  meet_event_at[event_kind] = cycle;
  meet_events[event_kind]++;
  for (int kind = 0; kind < 2; kind++)
    if (cycle - meet_return_at[kind] >= 0 && cycle - meet_return_at[kind] <= MEET_SPAN)
      meet_seen[kind][event_kind][MEET_SPAN+int'(cycle-meet_return_at[kind])]++;
endfunction

`ifndef GTM_NETLIST
always @(posedge clk) begin
  if (rst_n && meet_qid >= 0) begin
    if (dut.u_sched.u_queue_sched.u_away.expire_take && dut.u_sched.u_queue_sched.u_away.expire_rejoin
        && int'(dut.u_sched.u_queue_sched.u_away.i_expire_qid) == meet_qid)
      meet_return(0);
    if (dut.u_sched.u_queue_sched.u_away.open_take && int'(dut.u_sched.u_queue_sched.u_away.i_open_qid) == meet_qid)
      meet_return(1);
    if (dut.act_valid && dut.act_ready && int'(dut.act.qid) == meet_qid)
      meet_event(dut.act.op == ACT_MOVE ? MEET_MOVE : MEET_ACTIVATION);
    if (dut.enq_valid && dut.enq_ready && int'(dut.enq.qid) == meet_qid && dut.enq.op == ENQ_FLUSH)
      meet_event(MEET_FLUSH);
    if (dut.u_sched.u_queue_sched.i_qcfg_valid && !dut.u_sched.u_queue_sched.i_qcfg.enable
        && int'(dut.u_sched.u_queue_sched.i_qcfg.qid) == meet_qid) begin
      if (!meet_delete_prev) meet_event(MEET_DELETE);
      meet_delete_prev = 1'b1;
    end else begin
      meet_delete_prev = 1'b0;
    end
    // An activation of the queue waiting behind a rotation for the link
    // write port, with its move right behind it
    if (dut.u_sched.u_queue_sched.u_act.act_wants && !dut.u_sched.u_queue_sched.u_act.act_append
        && int'(dut.u_sched.u_queue_sched.u_act.act_head.qid) == meet_qid
        && dut.u_sched.u_queue_sched.u_loop.rotate_wr_r.valid
        && dut.u_sched.u_queue_sched.u_act.act_read_r.valid
        && dut.u_sched.u_queue_sched.u_act.act_read_r.act.op == ACT_MOVE
        && int'(dut.u_sched.u_queue_sched.u_act.act_read_r.act.qid) == meet_qid)
      meet_move_behind++;
    // Activations merged into a return in its last stage, its first stage
    // or its settle slot
    if (dut.u_sched.u_queue_sched.u_act.act_merge
        && int'(dut.u_sched.u_queue_sched.u_act.act_head.qid) == meet_qid)
      meet_merges[dut.u_sched.u_queue_sched.u_act.merge_last ? 0
                  : dut.u_sched.u_queue_sched.u_act.merge_read ? 1 : 2]++;
  end
end
`endif

// Fails unless the events of one kind met returns of one kind at every offset
// from two cycles before to two after
task automatic meet_check(string name, int kind, int event_kind);
  string seen = "";
  int missed = 0;
  for (int offset = -MEET_SPAN; offset <= MEET_SPAN; offset++) begin
    int count = meet_seen[kind][event_kind][offset+MEET_SPAN];
    if (count != 0) seen = {seen, $sformatf(" %0d:%0d", offset, count)};
    if (offset >= -2 && offset <= 2 && count == 0) missed++;
  end
  measured($sformatf("%s: %0d events and %0d returns, met at offsets (offset:count)%s", name,
                     meet_events[event_kind], meet_returns[kind], seen));
  if (missed != 0) tb_error($sformatf("%s: %0d of the offsets -2 to 2 were never met", name, missed));
endtask

// Waits for the watched queue's next return of a kind, at most limit cycles
task automatic meet_wait_return(int kind, int limit);
  longint seen = meet_returns[kind];
  longint start = cycle;
  while (meet_returns[kind] == seen) begin
    if (cycle - start > limit) fail($sformatf("queue %0d did not come back within %0d cycles", meet_qid, limit));
    @(posedge clk);
  end
endtask

// Waits for a queue's bytes at the egress, at most 20,000 cycles
task automatic meet_wait_bytes(int qid, longint bytes);
  longint start = cycle;
  while (queue_bytes[qid] < bytes) begin
    if (cycle - start > 20000) begin
`ifndef GTM_NETLIST
      $display("queue %0d: listed %0d away %0d wheel %0d pending %0d cells %0d", qid,
               dut.u_sched.u_queue_sched.u_away.append_tog_r[qid]
                   ^ dut.u_sched.u_queue_sched.u_away.leave_tog_r[qid],
               dut.u_sched.u_queue_sched.u_away.away_r[qid],
               dut.u_sched.u_queue_sched.u_away.wheel_r[qid], dut.u_sched.u_queue_sched.u_away.pending_r[qid],
               gm_queue_cells(qid));
`endif
      fail($sformatf("queue %0d sent %0d of %0d bytes within 20,000 cycles", qid, queue_bytes[qid], bytes));
    end
    @(posedge clk);
  end
endtask

// Two packets to an idle queue, the second one gap cycles after the first,
// and both gone before the next trial
task automatic meet_pair(int qid, int port, int gap, int idle);
  longint sent = queue_bytes[qid];
  offer(make_packet(qid, port, 1, 64, FAULT_NONE));
  wait_cycles(gap);
  offer(make_packet(qid, port, 1, 64, FAULT_NONE));
  while (queue_bytes[qid] < sent + 128) @(posedge clk);
  wait_cycles(idle);
endtask

// Activations, moves, flushes and deletes of a shaped queue in every cycle
// around its return from the wheel and from flight, and an activation that
// waits behind rotations with its move right behind it
task automatic test_shape_meet();
  localparam int QID = 300;
  localparam int OTHER_FIRST = 310;
  localparam int OTHERS = 8;
  int ports[2] = '{4, 5};
  int classes[2] = '{1, 3};
  real kind_rates[2] = '{1.0e9, 50.0e9};
  int sweep = 10;
  int home = 0;
  int calibrate;
  int return_after;
  int act_after;
  longint start;

  require_cmds();
  void'($value$plusargs("sweep=%d", sweep));
  enable_ports(16'h0030);
  create_queue(QID, ports[0], classes[0]);
  cmd_collect(0);
  meet_clear();
  meet_qid = QID;

  // An activation in every cycle around a return from the wheel (1 Gb/s,
  // 286 cycles per charge) and from flight (50 Gb/s, 6 cycles per charge).
  // The burst of one byte lets every packet close the bucket and empty the
  // queue. A first pair far apart measures when the return and the second
  // activation come after the first packet.
  for (int kind = 0; kind < 2; kind++) begin
    longint code = gm_shape_rate_code(kind_rates[kind]);
    int idle = int'(gm_shape_wait(-(longint'(2 * (64 + CHARGE_OVERHEAD)) << 24), code)) + 100;
    phase = kind == 0 ? "activations around a return from the wheel" : "activations around a return from flight";
    set_shaper(SHAPER_QUEUE, QID, 0, 0, code, 1);
    cmd_collect(0);
    wait_cycles(idle);
    calibrate = kind == 0 ? 600 : 200;
    start = cycle;
    meet_return_log[kind].delete();
    meet_pair(QID, ports[0], calibrate, idle);
    if (meet_return_log[kind].size() == 0) fail($sformatf("queue %0d never came back in %s", QID, phase));
    return_after = int'(meet_return_log[kind][0] - start);
    act_after = int'(meet_event_at[MEET_ACTIVATION] - start) - calibrate;
    for (int gap = return_after - act_after - sweep; gap <= return_after - act_after + sweep; gap++)
      if (gap > 0) meet_pair(QID, ports[0], gap, idle);
    meet_check(kind == 0 ? "activation around a return from the wheel"
                         : "activation around a return from flight", kind, MEET_ACTIVATION);
  end

  // Moves, flushes and deletes of the queue kept backlogged at 1 Gb/s, each
  // pushed so that it reaches its unit from sweep cycles before to sweep
  // cycles after a return from the wheel. The first command of each kind
  // measures its own delay.
  begin
    longint code = gm_shape_rate_code(kind_rates[0]);
    int period;
    int delay;
    set_shaper(SHAPER_QUEUE, QID, 0, 0, code, 64 + CHARGE_OVERHEAD);
    cmd_collect(0);
    stop_traffic = 1'b0;
    fork
      feed_backlog(QID, ports[0], 1, 64, 4);
      begin
        meet_wait_return(0, 20000);
        start = meet_return_at[0];
        meet_wait_return(0, 2000);
        period = int'(meet_return_at[0] - start);
        for (int event_kind = MEET_MOVE; event_kind <= MEET_DELETE; event_kind++) begin
          delay = -1;
          phase = event_kind == MEET_MOVE ? "moves around a return from the wheel"
              : event_kind == MEET_FLUSH ? "flushes around a return from the wheel"
              : "deletes around a return from the wheel";
          // The period varies by a cycle or two, so each offset is tried twice
          for (int trial = -1; trial < 2 * (2 * sweep + 1); trial++) begin
            int offset = trial % (2 * sweep + 1) - sweep;
            longint pushed;
            meet_wait_return(0, 20000);
            if (delay >= 0) wait_cycles(period - delay + offset > 0 ? period - delay + offset : 0);
            pushed = cycle;
            case (event_kind)
              MEET_MOVE: begin
                home = 1 - home;
                move_queue(QID, ports[home], classes[home]);
                cmd_collect(0);
              end
              MEET_FLUSH: begin
                flush_queue(QID);
                cmd_collect(0);
              end
              default: begin
                feed_hold[QID] = 1'b1;
                delete_queue(QID);
                cmd_collect(0);
                create_queue(QID, ports[home], classes[home]);
                set_shaper(SHAPER_QUEUE, QID, 0, 0, code, 64 + CHARGE_OVERHEAD);
                cmd_collect(0);
                feed_hold[QID] = 1'b0;
              end
            endcase
            if (delay < 0) delay = int'(meet_event_at[event_kind] - pushed);
          end
        end
        stop_traffic = 1'b1;
      end
    join
    meet_check("move around a return from the wheel", 0, MEET_MOVE);
    meet_check("flush around a return from the wheel", 0, MEET_FLUSH);
    meet_check("delete around a return from the wheel", 0, MEET_DELETE);
  end

  // An activation of an empty queue waiting behind rotations, with its move
  // behind it. Unshaped queues of one packet quantum in both classes of the
  // queue are filled while their ports are disabled, and then rotate at
  // every pop while the queue gets one packet and its move.
  set_shaper(SHAPER_QUEUE, QID, 0, 0, 0, 0, 1'b0);
  for (int other = 0; other < OTHERS; other++)
    create_queue(OTHER_FIRST + other, ports[other % 2], classes[other % 2], 64);
  cmd_collect(0);
  wait_cycles(2000);
  stop_traffic = 1'b0;
  phase = "a move behind an activation held by rotations";
  for (int trial = 0; trial < 2 * sweep; trial++) begin
    longint sent = queue_bytes[QID];
    foreach (ports[index]) reg_write(reg_port_cfg(ports[index]), PORT_CFG_RESET);
    for (int round = 0; round < 12; round++)
      for (int other = 0; other < OTHERS; other++)
        offer(make_packet(OTHER_FIRST + other, ports[other % 2], 1, 64, FAULT_NONE));
    for (int other = 0; other < OTHERS; other++)
      while (gm_queue_cells(OTHER_FIRST + other) < 12) @(posedge clk);
    enable_ports(16'h0030);
    wait_cycles(trial % 8);
    offer(make_packet(QID, ports[home], 1, 64, FAULT_NONE));
    home = 1 - home;
    move_queue(QID, ports[home], classes[home]);
    cmd_collect(0);
    while (queue_bytes[QID] < sent + 64) @(posedge clk);
    wait_cycles(200);
  end
  stop_traffic = 1'b1;
  measured($sformatf("move behind an activation held by rotations: %0d cycles in which the activation waited for the link write port with its move behind it",
                     meet_move_behind));
  if (meet_move_behind == 0) tb_error("no activation waited behind a rotation with its move behind it");

  // Activations held in the activation lane while a queue comes back from
  // the wheel, so that they merge into its return. A queue on port 6 at
  // 1 Gb/s with a burst of one byte is watched, and a packet of another queue,
  // activated just ahead of it in a class of port 5, waits behind the
  // rotations of the unshaped queues, which start when ports 4 and 5 are
  // enabled, until its forced append slot. The enable is swept so that the
  // hold ends from before to after the return.
  begin
    localparam int BLOCKER = OTHER_FIRST + OTHERS;
    localparam int WATCHED = OTHER_FIRST + OTHERS + 1;
    longint code = gm_shape_rate_code(kind_rates[0]);
    create_queue(WATCHED, 6, 2);
    create_queue(BLOCKER, ports[1], classes[1], 64);
    set_shaper(SHAPER_QUEUE, WATCHED, 0, 0, code, 1);
    cmd_collect(0);
    meet_qid = WATCHED;
    enable_ports(16'h0070);
    wait_cycles(2000);
    stop_traffic = 1'b0;
    phase = "activations held while the queue comes back from the wheel";
    for (int hold = 130; hold <= 130 + 10 * sweep; hold++) begin
      longint sent = queue_bytes[WATCHED];
      longint blocked = queue_bytes[BLOCKER];
      foreach (ports[index]) reg_write(reg_port_cfg(ports[index]), PORT_CFG_RESET);
      for (int round = 0; round < 12; round++)
        for (int other = 0; other < OTHERS; other++)
          offer(make_packet(OTHER_FIRST + other, ports[other % 2], 1, 64, FAULT_NONE));
      for (int other = 0; other < OTHERS; other++)
        while (gm_queue_cells(OTHER_FIRST + other) < 12) @(posedge clk);
      offer(make_packet(WATCHED, 6, 1, 64, FAULT_NONE));
      meet_wait_bytes(WATCHED, sent + 64);
      wait_cycles(hold);
      enable_ports(16'h0070);
      offer(make_packet(BLOCKER, ports[1], 1, 64, FAULT_NONE));
      offer(make_packet(WATCHED, 6, 1, 64, FAULT_NONE));
      meet_wait_bytes(WATCHED, sent + 128);
      meet_wait_bytes(BLOCKER, blocked + 64);
      wait_cycles(800);
    end
    stop_traffic = 1'b1;
    measured($sformatf("activations held while the queue comes back from the wheel: %0d merged into the return's last stage, %0d into its first stage and %0d into its settle slot",
                       meet_merges[0], meet_merges[1], meet_merges[2]));
    if (meet_merges[0] + meet_merges[1] + meet_merges[2] == 0)
      tb_error("no activation merged into a return of its queue");
  end

  // Every moved count is back at zero
`ifndef GTM_NETLIST
  wait_cycles(1000);
  for (int node = 0; node < NUM_NODES; node++)
    if (dut.u_sched.u_queue_sched.u_visit.moved_count_r[node] != 0)
      tb_error($sformatf("node %0d keeps a moved count of %0d", node,
                         dut.u_sched.u_queue_sched.u_visit.moved_count_r[node]));
`endif
  meet_qid = -1;
endtask
