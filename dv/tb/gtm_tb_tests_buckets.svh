// Lone and class-sharing shaped queues, each against its own exact bucket

localparam int WATCHES = 8;
localparam int PENDING_LIMIT = 8;

// Watched queues. A lone queue is checked against its ideal times I(k). A
// queue that shares its port is checked against the earliest cycle at which
// its bucket can be open, from bounds on its decisions that the egress shows.
int watch_count;
int watch_qid[WATCHES];
bit watch_ideal[WATCHES];
longint watch_rate[WATCHES];
longint watch_burst[WATCHES];
int watch_variation[WATCHES];
int watch_departures[WATCHES];
longint watch_level[WATCHES];
longint watch_time[WATCHES];
longint watch_first[WATCHES];
longint watch_last[WATCHES];
longint watch_charged[WATCHES];
longint watch_ideal_time[WATCHES];
longint watch_worst_late[WATCHES];
longint watch_worst_early[WATCHES];
int watch_off[WATCHES];
string watch_first_off[WATCHES];
int watch_closed[WATCHES];
longint watch_worst_closed[WATCHES];
longint watch_naive_level[WATCHES];
longint watch_naive_time[WATCHES];
int watch_naive_closed[WATCHES];
longint watch_naive_worst[WATCHES];
longint watch_earliest_first[WATCHES];
longint watch_latest_last[WATCHES];

// Egress of each port: the first beats of its last eight packets, and the
// stalls that the tests hold its ready low for
longint port_beats[NUM_PORTS][PENDING_LIMIT];
longint port_packets_seen[NUM_PORTS];
int port_stall[NUM_PORTS];
int stall_qid = -1;
int stall_length;
int stall_min;
int stall_max;
longint stalls;

function automatic longint bucket_refill(longint level, longint rate, longint elapsed, longint burst);
  longint cap = burst << 24;
  if (elapsed <= 0 || level >= cap) return level;
  if (elapsed > (cap - level) / rate + 1) return cap;
  level += rate * elapsed;
  return level > cap ? cap : level;
endfunction

function automatic int watch_add(int qid, longint rate, int burst, bit ideal, int variation);
  int slot = watch_count++;
  watch_qid[slot] = qid;
  watch_ideal[slot] = ideal;
  watch_rate[slot] = rate;
  watch_burst[slot] = burst;
  watch_variation[slot] = variation;
  watch_departures[slot] = 0;
  watch_level[slot] = longint'(burst) << 24;
  watch_time[slot] = -(longint'(1) << 40);
  watch_naive_level[slot] = longint'(burst) << 24;
  watch_naive_time[slot] = watch_time[slot];
  watch_charged[slot] = 0;
  watch_worst_late[slot] = 0;
  watch_worst_early[slot] = 0;
  watch_off[slot] = 0;
  watch_first_off[slot] = "";
  watch_closed[slot] = 0;
  watch_worst_closed[slot] = 0;
  watch_naive_closed[slot] = 0;
  watch_naive_worst[slot] = 0;
  return slot;
endfunction

// Each cycle, before the first beats of the cycle are taken
function automatic void watch_egress();
  if (watch_count == 0) return;
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (port_stall[port] > 0 && --port_stall[port] == 0) ready_mode[port] = READY_ALWAYS;
  end
endfunction

// A lone queue: the decision of packet k is at most 8 cycles after I(k) and
// never before it, seen at the first beats with the egress variation
function automatic void watch_ideal_departure(int slot, int length);
  longint charge = longint'(length + CHARGE_OVERHEAD) << 24;
  longint deviation;
  longint wait_cycles;
  longint late_bound = 8 + watch_variation[slot];

  if (watch_departures[slot] == 0) begin
    watch_first[slot] = cycle;
    watch_ideal_time[slot] = 0;
  end else begin
    wait_cycles = gm_shape_wait(watch_level[slot], watch_rate[slot]);
    if (wait_cycles < 1) wait_cycles = 1;
    watch_level[slot] = bucket_refill(watch_level[slot], watch_rate[slot], wait_cycles, watch_burst[slot]);
    watch_ideal_time[slot] += wait_cycles;
    deviation = cycle - watch_first[slot] - watch_ideal_time[slot];
    if (deviation > watch_worst_late[slot]) watch_worst_late[slot] = deviation;
    if (deviation < watch_worst_early[slot]) watch_worst_early[slot] = deviation;
    if (deviation > late_bound || deviation < -watch_variation[slot]) begin
      if (watch_off[slot] == 0)
        watch_first_off[slot] = $sformatf("queue %0d: departure %0d (%0d bytes) at cycle %0d, %0d cycles from its ideal time (bound %0d early, %0d late)",
                                          watch_qid[slot], watch_departures[slot], length, cycle, deviation,
                                          watch_variation[slot], late_bound);
      watch_off[slot]++;
    end
  end
  watch_level[slot] -= charge;
endfunction

// A queue that shares its port. Its decision D(k) is at most its first beat
// F(k) less the shortest delay to the egress. Packet j was decided no
// earlier than the first beat of the packet eight places ahead on its port,
// because a port takes a packet only while it has fewer than eight pending,
// and no earlier than the packet before it of its queue. So counted from the
// shortest delay its charge is made no earlier than E(j) below, and the
// bucket refilled from those charges is never below the true level. A
// departure that finds even that level below zero left from a closed
// bucket. We take no bound from idle cycles of the port, because the
// delay to the egress is bounded only for a port that takes every beat. The
// bucket with every charge at its first beat is kept beside it for figures.
function automatic void watch_shared_departure(int slot, int port, int length);
  longint charge = longint'(length + CHARGE_OVERHEAD) << 24;
  longint earliest = watch_time[slot];
  longint level;
  longint ahead;

  if (port_packets_seen[port] >= PENDING_LIMIT) begin
    ahead = port_beats[port][port_packets_seen[port] % PENDING_LIMIT] - 2;
    if (ahead > earliest) earliest = ahead;
  end
  if (earliest > cycle) earliest = cycle;
  if (earliest < watch_time[slot]) earliest = watch_time[slot];

  level = bucket_refill(watch_level[slot], watch_rate[slot], cycle - watch_time[slot], watch_burst[slot]);
  if (level < 0) begin
    longint early = gm_shape_wait(level, watch_rate[slot]);
    if (watch_closed[slot] == 0)
      watch_first_off[slot] = $sformatf("queue %0d: departure %0d (%0d bytes) at cycle %0d left from a closed bucket, at least %0d cycles before it could open",
                                        watch_qid[slot], watch_departures[slot], length, cycle, early);
    watch_closed[slot]++;
    if (early > watch_worst_closed[slot]) watch_worst_closed[slot] = early;
  end
  level = bucket_refill(watch_level[slot], watch_rate[slot], earliest - watch_time[slot], watch_burst[slot]);
  watch_level[slot] = level - charge;
  watch_time[slot] = earliest;

  level = bucket_refill(watch_naive_level[slot], watch_rate[slot], cycle - watch_naive_time[slot], watch_burst[slot]);
  if (level < 0) begin
    longint early = gm_shape_wait(level, watch_rate[slot]);
    watch_naive_closed[slot]++;
    if (early > watch_naive_worst[slot]) watch_naive_worst[slot] = early;
  end
  watch_naive_level[slot] = level - charge;
  watch_naive_time[slot] = cycle;

  if (watch_departures[slot] == 0) watch_earliest_first[slot] = earliest;
endfunction

// Every first beat, from record_departure
function automatic void watch_departure(int qid, int port, int length);
  if (watch_count == 0) return;
  for (int slot = 0; slot < watch_count; slot++)
    if (watch_qid[slot] == qid) begin
      if (watch_ideal[slot]) watch_ideal_departure(slot, length);
      else watch_shared_departure(slot, port, length);
      if (watch_departures[slot] == 0) watch_first[slot] = cycle;
      else watch_charged[slot] += watch_last[slot];
      watch_latest_last[slot] = cycle;
      watch_last[slot] = length + CHARGE_OVERHEAD;
      watch_departures[slot]++;
    end
  port_beats[port][port_packets_seen[port] % PENDING_LIMIT] = cycle;
  port_packets_seen[port]++;

  // The MAC holds its ready low after the first beat of a long packet
  if (qid == stall_qid && length >= stall_length) begin
    port_stall[port] = random_range(RNG_TEST, stall_min, stall_max);
    ready_mode[port] = READY_NEVER;
    stalls++;
  end
endfunction

// Whether the watched queue's bucket, charged at the first beats, is full
function automatic bit watch_full(int slot);
  return bucket_refill(watch_naive_level[slot], watch_rate[slot], cycle - watch_naive_time[slot],
                       watch_burst[slot]) >= longint'(watch_burst[slot]) << 24;
endfunction

function automatic void watch_stop();
  watch_count = 0;
  stall_qid = -1;
  for (int port = 0; port < NUM_PORTS; port++)
    if (port_stall[port] > 0) begin
      port_stall[port] = 0;
      ready_mode[port] = READY_ALWAYS;
    end
endfunction

// Bytes per cycle of a watched queue between its first and last departure
function automatic real watch_bps(int slot);
  longint span = watch_latest_last[slot] - watch_first[slot];
  return span <= 0 ? 0.0 : 8.0 * CLOCK_HZ * watch_charged[slot] / span;
endfunction

// A lone shaped queue of mixed or fixed lengths, kept backlogged, against
// its ideal times and its long-run rate
task automatic test_shape_alone();
  int qid = 72;
  int port = 1;
  int cls = 3;
  int quantum = 9216;
  int burst = 84;
  int length_min = 64;
  int length_max = 1518;
  int window = 10000;
  int variation = 4;
  int depth = 64;
  int kbits = 100000000;
  real rate;
  longint code;
  int slot;
  longint start;
  real measured_bps;
  real error;
  real spread = 0.0;
  real allowed;
  int held;

  void'($value$plusargs("qid=%d", qid));
  void'($value$plusargs("port=%d", port));
  void'($value$plusargs("class=%d", cls));
  void'($value$plusargs("kbits=%d", kbits));
  void'($value$plusargs("burst=%d", burst));
  void'($value$plusargs("length_min=%d", length_min));
  void'($value$plusargs("length_max=%d", length_max));
  void'($value$plusargs("window=%d", window));
  void'($value$plusargs("depth=%d", depth));
  rate = kbits * 1.0e3;
  code = gm_shape_rate_code(rate);

  stop_traffic = 1'b0;
  backlog_members = 0;
  backlog_turn = 0;
  enable_ports(NUM_PORTS'(1) << port);
  create_queue(qid, port, cls, quantum, 0);
  set_shaper(SHAPER_QUEUE, qid, 0, 0, code, burst);
  cmd_collect(0);

  // The class is paused while the queue fills, so that it is backlogged
  // from its first decision, which I(0) assumes
  pfc_send(port, NUM_CLASSES'(1) << cls, 65535);
  wait_cycles(4);
  prefill_queue(qid, port, cls, length_min, length_max, depth, burst + 2 * (length_max + CHARGE_OVERHEAD));
  wait_ingress_idle();
  wait_cycles(50);
  gm_shape_track(qid, code, burst, CHARGE_OVERHEAD, longint'(burst) << 24, variation);
  slot = watch_add(qid, code, burst, 1'b1, variation);
  fork
    keep_backlogged(qid, port, cls, length_min, length_max, depth);
  join_none
  pfc_send(port, NUM_CLASSES'(1) << cls, 0);
  start = cycle;
  phase = "lone shaped queue";
  wait_cycles(window);
  stop_traffic = 1'b1;
  wait fork;

  measured_bps = gm_shape_measured_bps(qid);
  error = measured_bps / rate - 1.0;
  held = gm_shape_bound_departures(qid);
  // Over a short window the two ends of the rate window can each move by
  // the departure bound, which the measure is allowed on top of 0.05 %
  if (gm_shape_span(qid) > 0) spread = real'(9 + 2 * variation) / gm_shape_span(qid);
  allowed = 0.0005 + (spread > 0.00005 ? spread : 0.0);
  measured($sformatf("queue %0d on port %0d, class %0d, shaped to %.3f Mb/s (code %0d), burst %0d bytes, %0d- to %0d-byte packets, %0d cycles: %0d departures, worst lateness %0d cycles (bound 8 plus %0d at the first beats), worst earliness %0d cycles (bound %0d), %0d departures off",
                     qid, port, cls, rate / 1.0e6, code, burst, length_min, length_max, window,
                     watch_departures[slot], watch_worst_late[slot], variation, -watch_worst_early[slot], variation,
                     watch_off[slot]));
  measured($sformatf("queue %0d: %.4f Mb/s over %0d held-back departures and %0d cycles, rate error %.4f %% (target 0.05 %%%0s)",
                     qid, measured_bps / 1.0e6, held, gm_shape_span(qid), 100.0 * error,
                     allowed > 0.0005 ? $sformatf(", plus %.4f %% for the departure bound over this window", 100.0 * (allowed - 0.0005)) : ""));
  if (watch_worst_late[slot] != gm_shape_worst(qid, 1) || watch_worst_early[slot] != gm_shape_worst(qid, 0))
    tb_error($sformatf("queue %0d: the testbench's ideal times give %0d to %0d cycles and the model's %0d to %0d",
                       qid, watch_worst_early[slot], watch_worst_late[slot], gm_shape_worst(qid, 0),
                       gm_shape_worst(qid, 1)));
  gm_shape_untrack(qid);
  watch_stop();
  if (watch_off[slot] != 0) fail(watch_first_off[slot]);
  if (held < 2) fail($sformatf("queue %0d had %0d held-back departures, too few to measure", qid, held));
  if (error > allowed || error < -allowed)
    fail($sformatf("queue %0d sent %.4f Mb/s against %.4f Mb/s, %.4f %% off", qid, measured_bps / 1.0e6,
                   rate / 1.0e6, 100.0 * error));

  set_shaper(SHAPER_QUEUE, qid, 0, 0, 0, 0, 1'b0);
  cmd_collect(0);
endtask

// Figures of a watched queue that shares its port, with the first packet
// that left from a closed bucket
function automatic void report_shared(int slot, string what, output string first_off);
  int qid = watch_qid[slot];
  longint span = watch_latest_last[slot] - watch_earliest_first[slot];
  real allowed_bytes = real'(watch_burst[slot]) + real'(watch_rate[slot]) * span / real'(1 << 24);
  measured($sformatf("queue %0d %0s shaped to %.3f Mb/s, burst %0d bytes: %0d departures, %0d left from a closed bucket (worst %0d cycles before it could open), %0d with every charge at its first beat (worst %0d cycles), %.4f Mb/s between its first and last departure",
                     qid, what, gm_shape_rate_bps(watch_rate[slot]) / 1.0e6, watch_burst[slot],
                     watch_departures[slot], watch_closed[slot], watch_worst_closed[slot],
                     watch_naive_closed[slot], watch_naive_worst[slot], watch_bps(slot) / 1.0e6));
  first_off = watch_first_off[slot];
  if (watch_departures[slot] >= 2 && real'(watch_charged[slot]) > allowed_bytes && first_off == "")
    first_off = $sformatf("queue %0d sent %0d bytes in %0d cycles, above its burst and rate (%.0f bytes)", qid,
                          watch_charged[slot], span, allowed_bytes);
endfunction

// A shaped queue that shares its class with a backlogged queue, and its port
// with a backlogged class, sent short, long and short packets. The MAC
// stalls after the first beat of each long packet. +backlogged keeps the
// shaped queue full of such triples rather than waiting for its bucket.
task automatic test_shape_shared();
  localparam int PORT = 2;
  localparam int SHAPED = 803;
  localparam int SAME_CLASS = 810;
  localparam int OTHER_CLASS = 811;
  int burst = 84;
  int kbits = 12000000;
  int window = 20000;
  int long_min = 4000;
  longint code;
  int slot;
  int triples = 0;
  string first_off;

  void'($value$plusargs("kbits=%d", kbits));
  void'($value$plusargs("burst=%d", burst));
  void'($value$plusargs("window=%d", window));
  code = gm_shape_rate_code(kbits * 1.0e3);

  stop_traffic = 1'b0;
  backlog_members = 0;
  backlog_turn = 0;
  enable_ports(NUM_PORTS'(1) << PORT);
  reg_write(reg_node_cfg(PORT, 1), 9216);
  reg_write(reg_node_cfg(PORT, 2), 9216);
  create_queue(SHAPED, PORT, 1, 9216);
  create_queue(SAME_CLASS, PORT, 1, 9216);
  create_queue(OTHER_CLASS, PORT, 2, 9216);
  set_shaper(SHAPER_QUEUE, SHAPED, 0, 0, code, burst);
  cmd_collect(0);

  slot = watch_add(SHAPED, code, burst, 1'b0, 4);
  stall_qid = SHAPED;
  stall_length = long_min;
  stall_min = 20;
  stall_max = 120;
  phase = "shaped queue beside backlogged queues";
  fork
    keep_backlogged(SAME_CLASS, 0, 1, 64, 256, 16);
    keep_backlogged(OTHER_CLASS, 1, 2, 64, 256, 16);
    while (!stop_traffic) begin
      bit backlogged = $test$plusargs("backlogged");
      if (backlogged ? gm_queue_cells(SHAPED) < 80
          : watch_departures[slot] == 3 * triples && watch_full(slot)) begin
        send_queue.push_back(make_packet(SHAPED, 3, 1, random_range(RNG_TEST, 64, 76), FAULT_NONE));
        send_queue.push_back(make_packet(SHAPED, 3, 1, random_range(RNG_TEST, long_min, 9216), FAULT_NONE));
        send_queue.push_back(make_packet(SHAPED, 3, 1, random_range(RNG_TEST, 64, 76), FAULT_NONE));
        triples++;
      end
      @(posedge clk);
    end
  join_none
  wait_cycles(window);
  stop_traffic = 1'b1;
  wait fork;

  report_shared(slot, $sformatf("in class 1 beside queue %0d, %0d triples", SAME_CLASS, triples), first_off);
  measured($sformatf("port %0d stalled %0d times for 20 to 120 cycles, %0d cycles", PORT, stalls, window));
  watch_stop();
  set_shaper(SHAPER_QUEUE, SHAPED, 0, 0, 0, 0, 1'b0);
  cmd_collect(0);
  if (first_off != "") fail(first_off);
endtask

// Four shaped and two unshaped queues in one class, on a port whose ready
// is high in 60 % of cycles
task automatic test_shape_class_mix();
  localparam int PORT = 2;
  int shaped[4] = '{803, 804, 805, 806};
  real rates[4] = '{12.0e9, 60.0e6, 400.0e6, 2.0e9};
  int unshaped[2] = '{810, 811};
  int slots[4];
  int window = 60000;
  int ready_duty = 600;
  string first_off;
  string off;

  void'($value$plusargs("window=%d", window));
  stop_traffic = 1'b0;
  backlog_members = 0;
  backlog_turn = 0;
  enable_ports(NUM_PORTS'(1) << PORT);
  foreach (shaped[index]) create_queue(shaped[index], PORT, 1, 1500);
  foreach (unshaped[index]) create_queue(unshaped[index], PORT, 1, 1500);
  foreach (shaped[index]) begin
    longint code = gm_shape_rate_code(rates[index]);
    int burst = index == 0 ? 84 : random_range(RNG_TEST, 84, 184);
    set_shaper(SHAPER_QUEUE, shaped[index], 0, 0, code, burst);
    slots[index] = watch_add(shaped[index], code, burst, 1'b0, 4);
  end
  cmd_collect(0);
  set_ready(PORT, READY_DUTY, ready_duty);

  phase = "four shaped and two unshaped queues in one class";
  fork
    keep_backlogged(803, 0, 1, 64, 600, 24);
    keep_backlogged(804, 1, 1, 64, 600, 24);
    keep_backlogged(805, 2, 1, 64, 600, 24);
    keep_backlogged(806, 3, 1, 64, 600, 24);
    keep_backlogged(810, 4, 1, 64, 1500, 48);
    keep_backlogged(811, 5, 1, 64, 1500, 48);
  join_none
  wait_cycles(window);
  stop_traffic = 1'b1;
  wait fork;

  foreach (shaped[index]) begin
    report_shared(slots[index], "in class 1 of six", off);
    if (first_off == "") first_off = off;
  end
  measured($sformatf("port %0d ready in %0d per mille of cycles, %0d cycles", PORT, ready_duty, window));
  watch_stop();
  set_ready(PORT, READY_ALWAYS);
  foreach (shaped[index]) set_shaper(SHAPER_QUEUE, shaped[index], 0, 0, 0, 0, 1'b0);
  cmd_collect(0);
  if (first_off != "") fail(first_off);
endtask

// A shaped queue of 64- to 1,518-byte packets held back by something other
// than its bucket, first with a burst of one 64-byte charge and then with
// the largest charge plus +hold cycles of its rate:
//   +held=class     beside +others unshaped queues of 64-byte packets in its
//                   class, whose quanta of 1,518 bytes it waits for
//   +held=port      alone on a port whose ready is high in +duty per mille
//                   of cycles
//   +held=weighted  in a weighted class of a port whose two other weighted
//                   classes are backlogged with 64-byte packets
// Only the class case has a stated long-run rate, for the larger burst.
// +control adds a third window with the queue's bucket unshaped, which shows
// the share that the scheduler gives the queue without its bucket.
// +charged_window runs only the larger burst, and checks the bytes charged
// over its window against the rate instead of the fitted rate, for a window
// too short to resolve 0.05 %. +port, +warmup and the cells that the shaped
// and the other queues are kept at (+depth, +other_depth) can be set.
task automatic test_shape_held();
  localparam int CLASS = 1;
  localparam int SHAPED = 301;
  localparam int UNSHAPED_QUANTUM = 1518;
  localparam int LARGEST_CHARGE = 1518 + CHARGE_OVERHEAD;
  localparam int EGRESS_SPREAD = 8 + 11 + 7 * 12;
  int port = 3;
  int others[$] = '{302, 303, 304};
  string held = "class";
  int other_count = 2;
  int kbits = 100000000;
  int duty = 350;
  int hold;
  int stated_burst;
  int warmup = 2000;
  int windows[3] = '{50000, 300000, 30000};
  int depth = 64;
  int other_depth;
  int backlog_cells;
  bit charged_window = $test$plusargs("charged_window");
  int variation = 4;
  int model_variation;
  longint code;
  int bursts[$];
  logic [NUM_CLASSES-1:0] paused;
  logic [NUM_CLASSES-1:0] other_classes = '0;
  string failures[$];

  void'($value$plusargs("held=%s", held));
  void'($value$plusargs("port=%d", port));
  void'($value$plusargs("warmup=%d", warmup));
  void'($value$plusargs("depth=%d", depth));
  void'($value$plusargs("others=%d", other_count));
  void'($value$plusargs("kbits=%d", kbits));
  void'($value$plusargs("duty=%d", duty));
  void'($value$plusargs("first_window=%d", windows[0]));
  void'($value$plusargs("window=%d", windows[1]));
  code = gm_shape_rate_code(kbits * 1.0e3);

  // The model's checks count from first beats. Beside other packets of its
  // port, a first beat can wait for up to seven pending packets of 12 beats
  // each, and behind a ready that is low at random for any time, so there
  // the model only gives the figures and the closed-bucket check of the
  // watch, which bounds decisions by the pending limit, is the check.
  model_variation = held == "port" ? 1 << 20 : variation + 7 * 12;
  if (held == "weighted") other_count = 2;
  if (held == "port") other_count = 0;
  while (others.size() > other_count) void'(others.pop_back());
  other_depth = held == "weighted" ? 48 : 16;
  void'($value$plusargs("other_depth=%d", other_depth));

  // Each other queue of the class sends up to ceil(1,518 / 64) packets of
  // its quantum at one class decision every second cycle. The other cases
  // have no such time, and take 100 cycles.
  hold = held == "class" ? other_count * (2 * ((UNSHAPED_QUANTUM + 63) / 64) + 2) : 100;
  void'($value$plusargs("hold=%d", hold));
  stated_burst = LARGEST_CHARGE + int'((hold * code + (1 << 24) - 1) >> 24);
  if (charged_window) begin
    bursts = '{stated_burst};
    windows[0] = windows[1];
  end else begin
    bursts = '{64 + CHARGE_OVERHEAD, stated_burst};
  end
  if ($test$plusargs("control")) bursts.push_back(0);

  // The model counts a packet in its queue up to its release, and up to 8
  // pending, one being sent and one or two awaiting their release can have
  // left the queue, each of up to 12 cells. A queue that holds more than
  // 11 x 12 cells in the model then still has a packet to decide.
  backlog_cells = 11 * 12 + 1;

  // Queues and classes
  stop_traffic = 1'b0;
  backlog_members = 0;
  backlog_turn = 0;
  enable_ports(NUM_PORTS'(1) << port);
  create_queue(SHAPED, port, CLASS, MTU_BYTES);
  foreach (others[index]) begin
    int cls = held == "weighted" ? CLASS + 1 + index : CLASS;
    if (held == "weighted") begin
      reg_write(reg_node_cfg(port, cls), UNSHAPED_QUANTUM);
      other_classes[cls] = 1'b1;
    end
    create_queue(others[index], port, cls, UNSHAPED_QUANTUM);
  end
  paused = other_classes | NUM_CLASSES'(1) << CLASS;
  fork
    keep_backlogged(SHAPED, 0, CLASS, 64, 1518, depth);
  join_none
  foreach (others[index]) begin
    automatic int qid = others[index];
    automatic int iport = 1 + index;
    fork
      keep_backlogged(qid, iport, queue_class[qid], 64, 64, other_depth);
    join_none
  end

  foreach (bursts[phase_index]) begin
    int burst = bursts[phase_index];
    int window = windows[phase_index];
    bit unshaped = burst == 0;
    bit stated = burst == stated_burst;
    longint other_bytes = 0;
    int slot;
    longint start;
    real rate;
    real error;
    real lag;
    int empty_cycles = 0;
    int thin_cycles = 0;
    string what;

    // Start from a full bucket and an empty port, with the shaped queue's
    // first beat not queued behind other packets, so that the ideal times
    // can count from it
    phase = unshaped ? $sformatf("unshaped queue in the %0s case", held)
            : $sformatf("shaped queue held back by its %0s, burst %0d bytes", held, burst);
    pfc_send(port, paused, 65535);
    wait_cycles(4);
    set_ready(port, READY_ALWAYS);
    set_shaper(SHAPER_QUEUE, SHAPED, 0, 0, code, burst, !unshaped);
    cmd_collect(0);
    wait_cycles(300);
    if (!unshaped) begin
      gm_shape_track(SHAPED, code, burst, CHARGE_OVERHEAD, longint'(burst) << 24, model_variation);
      gm_shape_allow_late(SHAPED, 1 << 30);
      slot = watch_add(SHAPED, code, burst, 1'b0, variation);
    end
    record_queue_stream(0, SHAPED);
    pfc_send(port, held == "weighted" ? NUM_CLASSES'(1) << CLASS : paused, 0);
    while (stream_count[0] < 1) @(posedge clk);
    if (held == "weighted") pfc_send(port, other_classes, 0);
    if (held == "port") set_ready(port, READY_DUTY, duty);

    wait_cycles(warmup);
    start = cycle;
    foreach (others[index]) other_bytes -= queue_bytes[others[index]];
    repeat (window) begin
      @(posedge clk);
      if (gm_queue_cells(SHAPED) == 0) empty_cycles++;
      if (gm_queue_cells(SHAPED) < backlog_cells) thin_cycles++;
    end
    foreach (others[index]) other_bytes += queue_bytes[others[index]];
    rate = fitted_rate(0, start);
    error = rate / gm_shape_rate_bps(code) - 1.0;
    lag = stream_lag(0, start, code, 0, 0) + 9.0;

    case (held)
      "class": what = $sformatf("beside %0d unshaped queues of 64-byte packets with quanta of %0d", other_count,
                                UNSHAPED_QUANTUM);
      "port": what = $sformatf("alone on a port ready in %0d per mille of cycles", duty);
      default: what = $sformatf("in a weighted class beside two backlogged weighted classes with quanta of %0d",
                                UNSHAPED_QUANTUM);
    endcase
    if (unshaped) begin
      measured($sformatf("queue %0d %0s, its bucket unshaped, %0d cycles: %0d departures, %.4f Gb/s, the other queues %.4f Gb/s, %0d cycles empty",
                         SHAPED, what, window, count_from(0, start), rate / 1.0e9, gbps(other_bytes, window),
                         empty_cycles));
      stop_stream(0);
      continue;
    end
    measured($sformatf("queue %0d %0s, shaped to %.3f Gb/s, burst %0d bytes (largest charge plus %0d cycles of the rate: %0s), %0d cycles: %0d departures, %.4f Gb/s, %.4f %% off the shaped rate%0s",
                       SHAPED, what, gm_shape_rate_bps(code) / 1.0e9, burst, hold, stated ? "yes" : "no",
                       window, count_from(0, start), rate / 1.0e9, 100.0 * error,
                       others.size() ? $sformatf(", the other queues %.4f Gb/s", gbps(other_bytes, window)) : ""));
    measured($sformatf("queue %0d, burst %0d bytes: worst lateness %0d cycles against the ideal times from its first departure, worst earliness %0d, worst lag behind its rate %.1f cycles, %0d departures from a closed bucket, %0d cycles empty",
                       SHAPED, burst, gm_shape_worst(SHAPED, 1), -gm_shape_worst(SHAPED, 0), lag,
                       watch_closed[slot], empty_cycles));

    // No departure from a closed bucket, here and in the model, which also
    // reports a departure more than its variation before the ideal time.
    // The rate is checked only where a rule states it.
    if (watch_closed[slot] != 0) failures.push_back(watch_first_off[slot]);
    if (held == "class" && stated && !charged_window && (error > 0.0005 || error < -0.0005))
      failures.push_back($sformatf("queue %0d beside %0d backlogged queues of its class with a burst of %0d bytes sent %.4f Gb/s against %.4f Gb/s, %.4f %% off (target 0.05 %%)",
                                   SHAPED, other_count, burst, rate / 1.0e9, gm_shape_rate_bps(code) / 1.0e9,
                                   100.0 * error));

    // Bytes charged over the window. The level of an exact bucket that loses
    // no refill stays between minus the largest charge and B, so over W
    // cycles it is charged R x W to within B plus the largest charge. Between
    // two of its own decisions the level is 0 to B at both ends, so there
    // the bound is B alone. The first beats follow the decisions by the
    // egress delay, 4 cycles either way, and a first beat can also wait for
    // the rest of the packet being sent (11 beats) and for up to 7 pending
    // packets ahead (12 beats each). So the decisions behind the first beats
    // of a span of W cycles span W plus or minus those 103 cycles, and each
    // bound grows by R times that spread.
    if (charged_window) begin
      longint charged = 0;
      longint origin = -1;
      longint credit;
      longint highest = -(longint'(1) << 62);
      longint lowest = longint'(1) << 62;
      longint worst_short = 0;
      longint worst_over = 0;
      real expected = real'(code) * window / real'(1 << 24);
      real spread_bytes = real'(code) * EGRESS_SPREAD / real'(1 << 24);
      real slack = burst + LARGEST_CHARGE + spread_bytes;
      real pair_slack = burst + spread_bytes;
      real shortfall;
      real pair_short;
      real pair_over;

      // Whole window, and every span between two departures in it
      for (int k = 0; k < stream_count[0]; k++) begin
        if (stream_cycles[0][k] <= start || stream_cycles[0][k] > start + window) continue;
        if (origin < 0) origin = stream_cycles[0][k];
        credit = (charged << 24) - code * (stream_cycles[0][k] - origin);
        if (highest - credit > worst_short) worst_short = highest - credit;
        if (credit - lowest > worst_over) worst_over = credit - lowest;
        if (credit > highest) highest = credit;
        if (credit < lowest) lowest = credit;
        charged += stream_charges[0][k];
      end
      shortfall = expected - charged;
      pair_short = real'(worst_short) / real'(1 << 24);
      pair_over = real'(worst_over) / real'(1 << 24);
      measured($sformatf("queue %0d %0s, burst %0d bytes, %0d cycles after %0d: charged %0d bytes, %.4f Gb/s (%.2f %% of %.4f Gb/s), %.0f bytes short of its rate times the window (bound %.0f either way), between two of its departures at most %.0f bytes short and %.0f over (bound %.0f), %0d cycles below %0d cells",
                         SHAPED, what, burst, window, warmup, charged, gbps(charged, window),
                         100.0 * charged / expected, gm_shape_rate_bps(code) / 1.0e9, shortfall, slack, pair_short,
                         pair_over, pair_slack, thin_cycles, backlog_cells));
      if (thin_cycles != 0)
        failures.push_back($sformatf("queue %0d held %0d cells or fewer in %0d cycles of the window, so it may not have been backlogged",
                                     SHAPED, backlog_cells - 1, thin_cycles));
      if (shortfall > slack || -shortfall > slack)
        failures.push_back($sformatf("queue %0d beside %0d backlogged queues of its class with a burst of %0d bytes was charged %0d bytes in %0d cycles, %.0f bytes %0s its rate times the window (bound %.0f)",
                                     SHAPED, other_count, burst, charged, window, shortfall > 0.0 ? shortfall : -shortfall,
                                     shortfall > 0.0 ? "below" : "above", slack));
      if (pair_short > pair_slack || pair_over > pair_slack)
        failures.push_back($sformatf("queue %0d beside %0d backlogged queues of its class with a burst of %0d bytes was charged, between two of its departures, %.0f bytes %0s its rate times their distance (bound %.0f)",
                                     SHAPED, other_count, burst, pair_short > pair_slack ? pair_short : pair_over,
                                     pair_short > pair_slack ? "below" : "above", pair_slack));
    end
    gm_shape_untrack(SHAPED);
    watch_stop();
    stop_stream(0);
  end

  stop_traffic = 1'b1;
  wait fork;
  set_ready(port, READY_ALWAYS);
  set_shaper(SHAPER_QUEUE, SHAPED, 0, 0, 0, 0, 1'b0);
  cmd_collect(0);
  if (failures.size() != 0) begin
    string reason = failures[0];
    for (int index = 1; index < failures.size(); index++) reason = {reason, "; ", failures[index]};
    fail(reason);
  end
endtask
