// Shaped queues with unshaped queues behind them in their class

// Shaped queues whose waits are shorter than the rejoin lead, beside two
// backlogged unshaped queues in one class of an always-ready port. A closing
// charge sends such a queue to the wheel, since other queues are behind it,
// and it must come back to the front within 8 cycles of its open cycle. The
// rounds run a queue at 100 Gb/s alone (waits of 2 and 3 cycles), queues
// with waits of exactly 4 and 7 cycles, and a queue at 50 Gb/s beside one
// with waits of 6, and the model checks every departure against its ideal
// time.
//
// The burst is one charge plus 16 cycles of the rate, so that a late
// decision never finds the bucket full and the open cycles stay those of the
// ideal times. The first packet takes that burst and leaves the level one
// charge and 12 cycles of the rate below zero, because a full bucket would
// let the ideal times run one cycle apart, which a class picked every second
// cycle cannot follow. A shaped queue's quantum of 65,535 bytes outlasts the
// round, since a queue whose deficit is spent waits at the tail for the
// others' quanta.
localparam int REJOIN_PORT = 9;
localparam int REJOIN_CLASS = 0;
localparam int REJOIN_FIRST_QID = 300;
localparam int REJOIN_QUANTUM = 65535;
localparam int REJOIN_OTHER_QUANTUM = 512;
localparam int REJOIN_LEAD = 8;
localparam int REJOIN_DEPTH = 32;
localparam int REJOIN_SETTLE = 20;
localparam int REJOIN_SETTLE_LATE = 40;

function automatic longint rejoin_code(int wait_cycles);
  return ((longint'(64 + CHARGE_OVERHEAD) << 24) + wait_cycles - 1) / wait_cycles;
endfunction

// The first packet of a shaped queue takes its burst and leaves the level
// one charge and 12 cycles of the rate below zero. Its charge is cold, since
// the bucket was set long before, and the specification bounds no return
// after a cold charge, so the first departures get a wide allowance until
// the queue has caught up.
task automatic rejoin_start(int qid, longint code, int burst, int departures, int variation);
  int drain = burst + 64 + CHARGE_OVERHEAD + int'((12 * code + (1 << 24) - 1) >> 24);
  record_queue_stream(qid - REJOIN_FIRST_QID, qid);
  gm_shape_track(qid, code, burst, CHARGE_OVERHEAD, longint'(burst) << 24, variation);
  gm_shape_allow_late(qid, REJOIN_SETTLE_LATE);
  offer(make_packet(qid, 2, REJOIN_CLASS, drain - CHARGE_OVERHEAD, FAULT_NONE));
  prefill_queue(qid, 2, REJOIN_CLASS, 64, 64, REJOIN_DEPTH);
  fork
    automatic int feed_qid = qid;
    automatic int limit = departures + 40 - REJOIN_DEPTH;
    rejoin_feed(feed_qid, 2, limit);
  join_none
endtask

// Deviations of the departures recorded in a stream from their ideal times,
// as the model takes them, from the settled departures on
function automatic void rejoin_deviations(int index, longint code, int burst, int count, int variation,
                                         output int late, output int early, output int outside);
  longint level = longint'(burst) << 24;
  longint ideal = 0;
  late = 0;
  early = 0;
  outside = 0;
  for (int k = 0; k < count && k < stream_count[index]; k++) begin
    if (k > 0) begin
      longint wait_cycles = gm_shape_wait(level, code);
      longint deviation;
      if (wait_cycles < 1) wait_cycles = 1;
      level += code * wait_cycles;
      if (level > longint'(burst) << 24) level = longint'(burst) << 24;
      ideal += wait_cycles;
      deviation = stream_cycles[index][k] - stream_cycles[index][0] - ideal;
      if (k >= REJOIN_SETTLE) begin
        if (deviation > late) late = int'(deviation);
        if (deviation < early) early = int'(deviation);
        if (deviation > 8 + variation || deviation < -variation) outside++;
      end
    end
    level -= longint'(stream_charges[index][k]) << 24;
  end
endfunction

// Keeps a queue at its depth with 64-byte packets, up to a number of packets
// when one is given
task automatic rejoin_feed(int qid, int iport, int limit);
  int offered = 0;
  while (!stop_traffic && (limit == 0 || offered < limit)) begin
    if (gm_queue_cells(qid) < REJOIN_DEPTH && send_queue.size() < 2) begin
      offer(make_packet(qid, iport, REJOIN_CLASS, 64, FAULT_NONE));
      offered++;
    end
    @(posedge clk);
  end
endtask

task automatic rejoin_round(longint rates[$], int departures, int variation, output int worst_late,
                            output int worst_early);
  int shaped[$];
  int shortest[$];
  int longest[$];
  int bursts[$];
  longint codes[$];
  int late[$];
  int early[$];
  int count[$];
  bit tracking[$];
  longint deadline;
  bit done;

  stop_traffic = 1'b0;
  foreach (rates[index]) begin
    int qid = REJOIN_FIRST_QID + index;
    longint code = rates[index];
    longint charge = longint'(64 + CHARGE_OVERHEAD) << 24;
    int burst = 64 + CHARGE_OVERHEAD + int'((16 * code + (1 << 24) - 1) >> 24);
    // The wait after a 64-byte charge from a level of zero up to one cycle
    // of the rate
    shortest.push_back(int'(gm_shape_wait(code - 1 - charge, code)));
    longest.push_back(int'(gm_shape_wait(-charge, code)));
    if (longest[index] >= REJOIN_LEAD)
      tb_error($sformatf("rate code %0d waits %0d cycles, not less than the rejoin lead", code, longest[index]));
    shaped.push_back(qid);
    codes.push_back(code);
    bursts.push_back(burst);
    tracking.push_back(1'b1);
    late.push_back(0);
    early.push_back(0);
    count.push_back(0);
    set_shaper(SHAPER_QUEUE, qid, 0, 0, code, burst);
  end
  cmd_collect(0);

  // The first shaped queue and the unshaped ones are filled while the class
  // is paused, so that each is backlogged from its first departure. A second
  // shaped queue starts once the first packet has left, so that its first
  // beat does not wait behind that long packet on the port. A shaped queue
  // gets 40 packets more than its checked departures, so that it is still
  // backlogged at the last of them and its deficit is not spent.
  pfc_send(REJOIN_PORT, 1 << REJOIN_CLASS, 65535);
  wait_cycles(4);
  rejoin_start(shaped[0], codes[0], bursts[0], departures, variation);
  for (int qid = REJOIN_FIRST_QID + 2; qid < REJOIN_FIRST_QID + 4; qid++)
    prefill_queue(qid, 3, REJOIN_CLASS, 64, 64, REJOIN_DEPTH);
  wait_ingress_idle();
  wait_cycles(50);
  for (int qid = REJOIN_FIRST_QID + 2; qid < REJOIN_FIRST_QID + 4; qid++)
    fork
      automatic int other = qid;
      rejoin_feed(other, 3, 0);
    join_none
  pfc_send(REJOIN_PORT, 1 << REJOIN_CLASS, 0);
  for (int index = 1; index < shaped.size(); index++) begin
    while (gm_shape_departures(shaped[0]) < 1) @(posedge clk);
    wait_cycles(40);
    rejoin_start(shaped[index], codes[index], bursts[index], departures, variation);
  end

  // Each shaped queue is followed up to its last checked departure
  deadline = cycle + 20 * departures;
  do begin
    @(posedge clk);
    done = 1'b1;
    foreach (shaped[index]) begin
      if (gm_shape_departures(shaped[index]) == REJOIN_SETTLE) gm_shape_allow_late(shaped[index], 0);
      if (tracking[index] && (gm_shape_departures(shaped[index]) >= departures || cycle >= deadline)) begin
        late[index] = int'(gm_shape_worst(shaped[index], 1));
        early[index] = int'(gm_shape_worst(shaped[index], 0));
        count[index] = gm_shape_departures(shaped[index]);
        gm_shape_untrack(shaped[index]);
        tracking[index] = 1'b0;
      end
      if (tracking[index]) done = 1'b0;
    end
  end while (!done);
  stop_traffic = 1'b1;
  wait fork;

  worst_late = 0;
  worst_early = 0;
  foreach (shaped[index]) begin
    int qid = shaped[index];
    int settled_late;
    int settled_early;
    int outside;
    rejoin_deviations(index, codes[index], bursts[index], count[index], variation, settled_late, settled_early,
                      outside);
    stop_stream(index);
    if (settled_late > worst_late) worst_late = settled_late;
    if (settled_early < worst_early) worst_early = settled_early;
    measured($sformatf("queue %0d at %.3f Gb/s, waits of %0d to %0d cycles, burst %0d bytes%0s: %0d departures, from departure %0d on %0d to %0d cycles from the ideal with %0d outside the bound of 8 late plus %0d either way for the egress, all %0d to %0d",
                       qid, gm_shape_rate_bps(codes[index]) / 1.0e9, shortest[index], longest[index], bursts[index],
                       rates.size() > 1 ? $sformatf(", beside a shaped queue at %.3f Gb/s",
                                                    gm_shape_rate_bps(codes[1 - index]) / 1.0e9) : "",
                       count[index], REJOIN_SETTLE + 1, settled_early, settled_late, outside, variation,
                       early[index], late[index]));
    if (count[index] < departures)
      tb_error($sformatf("queue %0d made %0d of its %0d departures", qid, count[index], departures));
    set_shaper(SHAPER_QUEUE, qid, 0, 0, 0, 0, 1'b0);
  end
  cmd_collect(0);
  expect_drained('{REJOIN_FIRST_QID, REJOIN_FIRST_QID + 1, REJOIN_FIRST_QID + 2, REJOIN_FIRST_QID + 3}, 20000);
endtask

task automatic test_shape_short_waits();
  int departures = 900;
  int variation = 4;
  longint alone[$];
  longint first_pair[$];
  longint second_pair[$];
  int late[3];
  int early[3];
  int worst_late = 0;
  int worst_early = 0;

  void'($value$plusargs("departures=%d", departures));
  void'($value$plusargs("variation=%d", variation));
  alone = '{gm_shape_rate_code(100.0e9)};
  first_pair = '{rejoin_code(4), rejoin_code(7)};
  second_pair = '{gm_shape_rate_code(50.0e9), rejoin_code(6)};
  if (64 * (departures + 40) + 1024 >= REJOIN_QUANTUM)
    tb_error($sformatf("%0d departures would spend the quantum of %0d bytes", departures, REJOIN_QUANTUM));
  enable_ports(1 << REJOIN_PORT);
  for (int index = 0; index < 2; index++)
    create_queue(REJOIN_FIRST_QID + index, REJOIN_PORT, REJOIN_CLASS, REJOIN_QUANTUM);
  for (int index = 2; index < 4; index++)
    create_queue(REJOIN_FIRST_QID + index, REJOIN_PORT, REJOIN_CLASS, REJOIN_OTHER_QUANTUM);
  cmd_collect(0);

  phase = "a shaped queue at 100 Gb/s";
  rejoin_round(alone, departures, variation, late[0], early[0]);
  phase = "shaped queues with waits of 4 and 7 cycles";
  rejoin_round(first_pair, departures, variation, late[1], early[1]);
  phase = "shaped queues at 50 Gb/s and with waits of 6 cycles";
  rejoin_round(second_pair, departures, variation, late[2], early[2]);
  foreach (late[round]) begin
    if (late[round] > worst_late) worst_late = late[round];
    if (early[round] < worst_early) worst_early = early[round];
  end
  measured($sformatf("waits of 2 to 7 cycles beside two unshaped queues: departures %0d to %0d cycles from their ideal times (bound 8 late, plus %0d either way for the egress)",
                     worst_early, worst_late, variation));
endtask
