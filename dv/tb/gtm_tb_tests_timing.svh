// Flush pace, flushes under arrivals and the hold of queue bucket settings

// Releases of one watched queue, and packets ended on the egress
int pace_qid = -1;
bit pace_watch;
longint pace_releases;
longint pace_first_release;
longint pace_last_release;
longint pace_worst_gap;
longint pace_worst_gap_cycle;
longint packet_ends;

always @(posedge clk) begin
  if (rst_n && m_tvalid === 1'b1 && m_tlast === 1'b1) packet_ends++;
  if (rst_n && pace_watch && occ_rel_valid === 1'b1 && occ_rel.rel_queue && int'(occ_rel.qid) == pace_qid) begin
    if (pace_releases > 0 && cycle - pace_last_release > pace_worst_gap) begin
      pace_worst_gap = cycle - pace_last_release;
      pace_worst_gap_cycle = cycle;
    end
    if (pace_releases == 0) pace_first_release = cycle;
    pace_last_release = cycle;
    pace_releases++;
  end
end

// First beats of every port
function automatic longint first_beats_all();
  longint total = 0;
  for (int port = 0; port < NUM_PORTS; port++) total += starts[port];
  return total;
endfunction

// Flush of a backlog of 64-byte packets that holds most of the buffer, on a
// stalled port, while the other ports end a packet in every cycle. The other
// traffic has a pool of its own, so that it still finds room. The flush releases then wait for
// cycles that the egress leaves free, and take one by holding the egress
// once one has waited 10 cycles, so the releases of the flushed queue must
// come at most 12 cycles apart.
task automatic test_flush_pace();
  localparam int FLUSH_QID = 60;
  localparam int FLUSH_PRIO = 1;
  localparam int OTHER_CELLS = 2048;
  localparam int RELEASE_SPACING = 12;
  int backlog = 12000;
  int other_backlog = 1500;
  longint cycles;
  longint start_cycle;
  longint start_ends;
  longint before_ends;
  int flushed;
  int held;
  int bound;
  real before_rate;
  real flush_rate;
  real release_rate;

  void'($value$plusargs("backlog=%d", backlog));
  require_cmds();
  reg_write(reg_prio(FLUSH_PRIO, PRIO_MAP), 1 | 'h100);
  reg_write(reg_pool_size(1), NUM_CELLS - OTHER_CELLS);
  reg_write(reg_pool_size(0), OTHER_CELLS);
  set_ready_all(READY_NEVER);
  enable_ports('1);
  create_queue(FLUSH_QID, 0, 1);
  for (int index = 0; index < 60; index++) begin
    create_queue(100 + index, 1 + index % (NUM_PORTS - 1), index / (NUM_PORTS - 1));
    active_queues.push_back(100 + index);
  end
  cmd_collect(0);

  phase = "backlogs";
  send_burst(FLUSH_QID, 0, FLUSH_PRIO, backlog, 64);
  for (int index = 0; index < other_backlog; index++)
    offer(make_packet(random_queue(), random_range(RNG_TEST, 0, NUM_PORTS - 1), 0, 64, FAULT_NONE));
  wait_ingress_idle();
  wait_cycles(200);

  for (int port = 1; port < NUM_PORTS; port++) set_ready(port, READY_ALWAYS);
  fork
    begin
      while (!stop_traffic)
        offer(make_packet(random_queue(), random_range(RNG_TEST, 0, NUM_PORTS - 1), 0, 64, FAULT_NONE));
    end
    begin
      phase = "egress at full rate";
      wait_cycles(300);
      before_ends = packet_ends;
      start_cycle = cycle;
      wait_cycles(1000);
      before_rate = real'(packet_ends - before_ends) / (cycle - start_cycle);

      phase = "flush of the 64-byte backlog";
      flushed = gm_flushed();
      held = gm_queue_cells(FLUSH_QID);
      pace_qid = FLUSH_QID;
      pace_watch = 1'b1;
      start_ends = packet_ends;
      start_cycle = cycle;
      cmd_time(OP_FLUSH, FLUSH_QID, cycles);
      pace_watch = 1'b0;
      flush_rate = real'(packet_ends - start_ends) / (cycle - start_cycle);
      flushed = gm_flushed() - flushed;
      stop_traffic = 1'b1;
    end
  join
  stop_traffic = 1'b0;
  wait_ingress_idle();

  bound = 16 * flushed + 200;
  release_rate = pace_releases > 1 ? real'(pace_releases - 1) / (pace_last_release - pace_first_release) : 0.0;
  measured($sformatf("egress before the flush: %.4f packets ended per cycle", before_rate));
  measured($sformatf("flush of %0d 64-byte packets (%0d queued): %0d cycles (bound 16 per cell plus 200 = %0d), %0d releases of the queue, one per %.2f cycles, longest gap %0d cycles at cycle %0d (bound %0d)",
                     flushed, held, cycles, bound, pace_releases, release_rate == 0.0 ? 0.0 : 1.0 / release_rate,
                     pace_worst_gap, pace_worst_gap_cycle, RELEASE_SPACING));
  measured($sformatf("egress during the flush: %.4f packets ended per cycle (at least %.4f with one cycle in 12 to the releases and one cell read in 16 to the free engine)",
                     flush_rate, 1.0 - 1.0 / 12 - 1.0 / 16));

  if (before_rate < 0.99) tb_error($sformatf("the egress ended only %.4f packets per cycle before the flush", before_rate));
  // Up to eight packets wait at the stalled port's egress and are not flushed
  if (flushed < held - 8) tb_error($sformatf("the flush discarded %0d packets of the %0d queued", flushed, held));
  if (pace_releases != flushed) tb_error($sformatf("%0d releases of the flushed queue for %0d discards", pace_releases, flushed));
  if (pace_worst_gap > RELEASE_SPACING)
    tb_error($sformatf("flush releases %0d cycles apart at cycle %0d", pace_worst_gap, pace_worst_gap_cycle));
  if (cycles > bound) tb_error($sformatf("the flush took %0d cycles, above its bound of %0d", cycles, bound));
  if (flush_rate < 1.0 - 1.0 / 12 - 1.0 / 16)
    tb_error($sformatf("the egress ended %.4f packets per cycle during the flush", flush_rate));
  set_ready(0, READY_ALWAYS);
endtask

// Flushes of a queue that takes a new packet in every cycle from a little
// before the flush until a little after its completion. Its port is always
// ready, so pops of the queue meet the flushes and the enqueues that follow
// them at many offsets, and the model checks each packet's fate. The queue
// drains between rounds, because under arrivals in every cycle it grows by
// half a packet per cycle and each flush would take longer than the last.
bit arrivals_on;

task automatic test_flush_arrivals();
  localparam int FLUSH_QID = 70;
  int flushes = 200;
  int flushes_with_discards = 0;
  int discards;
  int first_failures;

  void'($value$plusargs("flushes=%d", flushes));
  require_cmds();
  enable_ports('1);
  create_queue(FLUSH_QID, 0, 2);
  cmd_collect(0);
  first_failures = cmd_failures;

  phase = "flushes under arrivals";
  fork
    begin
      while (!stop_traffic)
        if (arrivals_on)
          offer(make_packet(FLUSH_QID, random_range(RNG_TEST, 0, NUM_PORTS - 1), 0,
                            random_range(RNG_TEST, 64, 128), FAULT_NONE));
        else
          @(posedge clk);
    end
    begin
      for (int index = 0; index < flushes; index++) begin
        arrivals_on = 1'b1;
        // Short leads catch the queue just activated, long ones with a backlog
        wait_cycles(index % 3 == 0 ? random_range(RNG_TEST, 0, 8) : random_range(RNG_TEST, 9, 60));
        discards = gm_flushed();
        flush_queue(FLUSH_QID);
        cmd_collect(0);
        wait_cycles(random_range(RNG_TEST, 0, 20));
        arrivals_on = 1'b0;
        if (gm_flushed() > discards) flushes_with_discards++;
        wait_ingress_idle();
        while (gm_queue_cells(FLUSH_QID) != 0) @(posedge clk);
      end
      stop_traffic = 1'b1;
    end
  join
  stop_traffic = 1'b0;

  measured($sformatf("%0d flushes of a queue with a packet arriving in every cycle around each, %0d of them discarding, %0d packets sent, %0d discarded",
                     flushes, flushes_with_discards, gm_sent(), gm_flushed()));
  if (cmd_failures != first_failures) tb_error($sformatf("%0d flushes failed", cmd_failures - first_failures));
  if (flushes_with_discards < flushes / 2)
    tb_error($sformatf("only %0d of %0d flushes discarded a packet", flushes_with_discards, flushes));
endtask

// Queue bucket settings under back-to-back 64-byte traffic. Each setting
// holds all decisions for 6 cycles. The ports cannot date a decision, but
// every first beat follows its own decision and at most eight packets per
// port are pending, so over a window the first beats can exceed the
// decisions of the window by 16 x 8 packets only, plus one for the pick
// still waiting for its pop. With settings spaced so that no two holds
// overlap, the window then holds at most its length less 6 per setting,
// plus that slack.
task automatic test_set_hold();
  localparam int HOLD = 6;
  localparam int SLACK = NUM_PORTS * 8 + 2;
  int window = 6000;
  int settings = 0;
  int status;
  longint start_cycle;
  longint start_beats;
  longint cycles;
  longint beats;
  longint bound;
  real reference;
  real rates[3];

  void'($value$plusargs("window=%d", window));
  enable_ports('1);
  create_spread_queues(NUM_QUEUES < 1024 ? NUM_QUEUES : 1024);

  fork
    begin
      while (!stop_traffic)
        offer(make_packet(random_queue(), random_range(RNG_TEST, 0, NUM_PORTS - 1),
                          random_range(RNG_TEST, 0, NUM_CLASSES - 1), 64, FAULT_NONE));
    end
    begin
      while (ingress_packets < 3000) @(posedge clk);
      set_ready_all(READY_NEVER);
      wait_cycles(1500);
      set_ready_all(READY_ALWAYS);
      wait_cycles(200);

      phase = "reference window";
      start_beats = first_beats_all();
      start_cycle = cycle;
      wait_cycles(window);
      reference = real'(first_beats_all() - start_beats) / (cycle - start_cycle);

      // Unshaped settings of queues with packets and of one without
      phase = "settings";
      start_beats = first_beats_all();
      start_cycle = cycle;
      while (cycle - start_cycle < window) begin
        int qid = settings % 4 == 3 ? dead_queue() : random_queue();
        set_shaper(0, qid, 0, 0, 0, 0, 1'b0);
        do reg_read(REG_CMD_STATUS, status); while (status[4:0] != 0);
        cmd_collect(0);
        settings++;
        wait_cycles(2 * HOLD);
      end
      cycles = cycle - start_cycle;
      beats = first_beats_all() - start_beats;
      measure_rates(1000, rates);
      stop_traffic = 1'b1;
    end
  join

  bound = cycles - HOLD * settings + SLACK;
  measured($sformatf("%0d cycles without settings: %.4f first beats per cycle", window, reference));
  measured($sformatf("%0d cycles with %0d queue bucket settings: %0d first beats (%.4f per cycle), at most %0d with a hold of %0d cycles per setting and %0d packets of slack",
                     cycles, settings, beats, real'(beats) / cycles, bound, HOLD, SLACK));
  measured($sformatf("after the settings: %.4f first beats per cycle", rates[2]));
  if (beats > bound)
    tb_error($sformatf("%0d first beats in %0d cycles with %0d settings, above %0d", beats, cycles, settings, bound));
  if (reference * cycles <= bound)
    tb_error($sformatf("the egress carried %.4f first beats per cycle without settings, which the bound of %0d in %0d cycles would not catch",
                       reference, bound, cycles));
endtask
