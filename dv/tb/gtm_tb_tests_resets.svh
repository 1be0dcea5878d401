// Queue bucket settings pushed again and again while the shaped queue sends

// For each setting, the cycle after which it completed and the CMD_STATUS
// read that first showed it complete
longint churn_from[$];
longint churn_seen[$];
int churn_offered;
int churn_length_min;
int churn_length_max;

// Shared with the stall watch, which runs in a process of its own. Verilator
// gives a forked process its own copy of the task's locals, so these must
// live here.
bit churning;
longint churn_stalled;

// Pushes SET_SHAPER with the arguments already in the registers and reads
// its completion. CMD_STATUS.CPL rises in the cycle of the completion, so
// polling it places the completion after the start of the last read that
// still showed none.
task automatic churn_setting(int qid);
  int status;
  int cpl;
  int polls = 0;
  longint from;

  cmd_push(OP_SET_SHAPER, qid, SHAPER_QUEUE << 24);
  from = cycle - 1;
  forever begin
    longint started = cycle;
    reg_read(REG_CMD_STATUS, status);
    if (status[12:8] != 0) break;
    from = started;
    if (++polls > 1000) fail("SET_SHAPER never completed");
  end
  churn_from.push_back(from);
  churn_seen.push_back(cycle);
  reg_read(REG_CMD_CPL, cpl);
  if (!cpl[31]) begin
    tb_error("CMD_CPL without VALID while CMD_STATUS.CPL was not zero");
  end else begin
    cmd_outstanding--;
    cmd_completions++;
    if (cpl[3:0] != 0) cmd_failures++;
  end
endtask

// Keeps the queue at up to four packets, counting those on their way in
task automatic churn_feed(int qid, int prio);
  while (!stop_traffic) begin
    if (churn_offered - stream_count[0] < 4) begin
      offer(make_packet(qid, 0, prio, random_range(RNG_TEST, churn_length_min, churn_length_max), FAULT_NONE));
      churn_offered++;
    end else begin
      @(posedge clk);
    end
  end
endtask

// The last setting that can have completed before a cycle, or -1
function automatic int churn_setting_before(longint at);
  int low = 0;
  int high = churn_from.size() - 1;
  int found = -1;
  while (low <= high) begin
    int middle = (low + high) / 2;
    if (churn_from[middle] < at) begin
      found = middle;
      low = middle + 1;
    end else begin
      high = middle - 1;
    end
  end
  return found;
endfunction

// SET_SHAPER of one queue pushed 11 to 40 cycles after the completion of the
// one before, while it sends 64- to 1,518-byte packets. Every decision after
// a completion is charged to the new setting, whose bucket is full at the
// completion.
task automatic test_shape_set_churn();
  localparam int QID = 72;
  localparam int PORT = 1;
  localparam int CLASS = 3;
  localparam int QUANTUM = 9216;
  localparam longint RATE = 86846765;
  localparam int BURST = 84;
  localparam int VARIATION = 4;
  localparam int SAMPLES = 6;
  localparam int LARGEST_CHARGE = 1518 + CHARGE_OVERHEAD;
  int window = 20000;
  int stall_limit = 1000;
  int delay_low = -1000000;
  int delay_high = 1000000;
  int sample_low[$];
  int sample_high[$];
  longint start;
  longint stop;
  int gap_min = 1 << 30;
  int gap_max = 0;
  int settings;
  int departures;
  int minimum;
  int chained = 0;
  int origin;
  longint charged;
  longint lowest;
  longint level;
  longint worst_late = 0;
  real worst_over = -1.0e9;
  string first_over = "";

  void'($value$plusargs("window=%d", window));
  void'($value$plusargs("stall_limit=%d", stall_limit));
  churn_from.delete();
  churn_seen.delete();
  churn_offered = 0;
  stop_traffic = 1'b0;

  enable_ports(NUM_PORTS'(1) << PORT);
  create_queue(QID, PORT, CLASS, QUANTUM);
  cmd_collect(0);
  record_queue_stream(0, QID);
  reg_write(REG_CMD_ARG2, int'(RATE));
  reg_write(REG_CMD_ARG3, BURST | 1 << 24);
  churn_setting(QID);

  // Delay from a decision to its first beat, which the specification does
  // not give. A setting that meets the backlogged queue well inside the wait
  // of a 1,518-byte charge (281 cycles) brings it back, and its decision
  // comes 1 to 8 cycles after the completion. So each sample bounds the
  // delay, and every delay lies within the variation of every other.
  phase = "settings that meet the queue waiting after a 1,518-byte packet";
  churn_length_min = 1518;
  churn_length_max = 1518;
  fork
    churn_feed(QID, CLASS);
  join_none
  wait_departures(0, 3, 5000);
  for (int attempt = 0; sample_low.size() < SAMPLES; attempt++) begin
    int count;
    int at;
    bit waiting;
    if (attempt == 4 * SAMPLES) fail($sformatf("queue %0d: only %0d settings met it waiting", QID, sample_low.size()));
    wait_departures(0, 1, 2000);
    count = stream_count[0];
    wait_cycles(random_range(RNG_TEST, 40, 120));
    at = churn_from.size();
    waiting = stream_count[0] == count && gm_queue_cells(QID) != 0;
    churn_setting(QID);
    if (!waiting) continue;
    while (stream_count[0] == count && cycle < churn_seen[at] + 2000) @(posedge clk);
    if (stream_count[0] == count) fail($sformatf("queue %0d did not send after the setting at cycle %0d", QID,
                                                 churn_seen[at]));
    sample_low.push_back(int'(stream_cycles[0][count] - churn_seen[at] - 8));
    sample_high.push_back(int'(stream_cycles[0][count] - churn_from[at]));
  end
  foreach (sample_low[index]) begin
    if (sample_low[index] > delay_low) delay_low = sample_low[index];
    if (sample_high[index] < delay_high) delay_high = sample_high[index];
  end
  if (delay_low - delay_high > VARIATION)
    fail($sformatf("first beats after settings of the waiting queue give delays from %0d to %0d cycles, not within a variation of %0d of one delay",
                   delay_low, delay_high, VARIATION));
  delay_low -= VARIATION;
  delay_high += VARIATION;
  if (delay_low < 1) delay_low = 1;
  measured($sformatf("delay from a decision to its first beat %0d to %0d cycles, from %0d settings that met the queue waiting",
                     delay_low, delay_high, SAMPLES));

  // Settings under mixed traffic
  phase = "settings pushed 11 to 40 cycles after a completion";
  churn_length_min = 64;
  churn_length_max = 1518;
  churning = 1'b1;
  churn_stalled = 0;
  fork
    while (churning) begin
      longint last = stream_count[0] > 0 ? stream_cycles[0][stream_count[0] - 1] : cycle;
      if (cycle - last > churn_stalled) churn_stalled = cycle - last;
      if (cycle - last > stall_limit)
        fail($sformatf("queue %0d sent nothing for %0d cycles while settings were pushed", QID, stall_limit));
      @(posedge clk);
    end
  join_none
  start = cycle;
  departures = stream_count[0];
  settings = churn_from.size();
  while (cycle - start < window) begin
    churn_setting(QID);
    if (churn_seen.size() > settings + 1) begin
      int gap = int'(churn_seen[$] - churn_seen[$ - 1]);
      if (gap < gap_min) gap_min = gap;
      if (gap > gap_max) gap_max = gap;
    end
    wait_cycles(random_range(RNG_TEST, 11, 40));
  end
  stop = cycle;
  churning = 1'b0;
  settings = churn_from.size() - settings;
  departures = stream_count[0] - departures;
  stop_stream(0);
  stop_traffic = 1'b1;
  wait fork;

  // Every decision against the bucket of the setting in force. A decision in
  // the cycle of a completion is charged to the old setting. A completion,
  // after the start of the last poll that showed none and by the read that
  // showed it, can separate two decisions (each a first beat less a delay in
  // the measured range), and then the later one may have found a full
  // bucket. Departures that nothing separates are one bucket's: the charges
  // from any of them up to the last exceed the burst and the refill over
  // that span plus the variation by nothing.
  for (int k = 0; k < stream_count[0]; k++) begin
    longint at = stream_cycles[0][k];
    longint charge = longint'(stream_charges[0][k]) << 24;
    bit split = k == 0;
    if (!split) begin
      int last = churn_setting_before(at - delay_low);
      split = last >= 0 && churn_seen[last] >= stream_cycles[0][k - 1] - delay_high;
    end
    if (split) begin
      origin = k;
      charged = 0;
      lowest = 0;
      level = (longint'(BURST) << 24) - charge;
    end else begin
      longint credit = (charged << 24) - RATE * (at - stream_cycles[0][origin]);
      longint excess = credit - lowest - (longint'(BURST) << 24) - RATE * VARIATION;
      longint spacing = gm_shape_wait(level, RATE);
      chained++;
      if (real'(excess) / real'(1 << 24) > worst_over) worst_over = real'(excess) / real'(1 << 24);
      if (excess > 0 && first_over == "")
        first_over = $sformatf("queue %0d: departure at cycle %0d exceeds its bucket by %.1f bytes, with no completion possible since the departure at cycle %0d",
                               QID, at, real'(excess) / real'(1 << 24), stream_cycles[0][origin]);
      if (credit < lowest) lowest = credit;
      if (spacing < 1) spacing = 1;
      if (at - stream_cycles[0][k - 1] - spacing > worst_late) worst_late = at - stream_cycles[0][k - 1] - spacing;
      level = bucket_refill(level, RATE, at - stream_cycles[0][k - 1], BURST) - charge;
    end
    charged += stream_charges[0][k];
  end

  // The rate alone gives at least this many departures in the window, in
  // charges of the largest packet, and we allow 10 % for the ends of the window
  minimum = int'(0.9 * real'(RATE) * (stop - start) / real'(1 << 24) / LARGEST_CHARGE);
  measured($sformatf("queue %0d shaped to %.1f Gb/s, burst %0d bytes, %0d cycles: %0d settings completed %0d to %0d cycles apart, %0d departures (at least %0d), largest lateness %0d cycles, longest time without a departure %0d cycles (limit %0d)",
                     QID, gm_shape_rate_bps(RATE) / 1.0e9, BURST, stop - start, settings, gap_min, gap_max,
                     departures, minimum, worst_late, churn_stalled, stall_limit));
  measured($sformatf("queue %0d: %0d of %0d departures follow one of their bucket with no completion possible between, worst excess over the bucket %0s bytes (bound 0), lateness measured on these",
                     QID, chained, stream_count[0], worst_text(worst_over)));

  set_shaper(SHAPER_QUEUE, QID, 0, 0, 0, 0, 1'b0);
  cmd_collect(0);
  expect_drained('{QID}, 20000);
  if (first_over != "") fail(first_over);
  if (chained == 0) fail($sformatf("queue %0d: no departure could be checked against its bucket", QID));
  if (departures < minimum)
    fail($sformatf("queue %0d sent %0d packets in %0d cycles, below the %0d that its rate gives", QID, departures,
                   stop - start, minimum));
endtask
