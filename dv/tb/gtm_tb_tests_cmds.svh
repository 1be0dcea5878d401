// Queue command tests

// Release events by queue, and the queue named by the last shared release
longint queue_releases[MAX_QUEUES];
longint queue_release_cycle[MAX_QUEUES];
longint shared_releases;
int shared_release_qid;

always @(posedge clk)
  if (rst_n && occ_rel_valid === 1'b1) begin
    if (occ_rel.rel_queue) begin
      queue_releases[occ_rel.qid]++;
      queue_release_cycle[occ_rel.qid] = cycle;
    end
    if (occ_rel.rel_shared && !occ_rel.rel_queue) begin
      shared_releases++;
      shared_release_qid = int'(occ_rel.qid);
    end
  end

// First beats on the egress by port: the queue of the latest packet and of
// the one before it
int start_qid[NUM_PORTS];
int start_previous_qid[NUM_PORTS];
longint starts[NUM_PORTS];
bit port_mid_packet[NUM_PORTS];

always @(posedge clk)
  if (!rst_n) begin
    for (int port = 0; port < NUM_PORTS; port++) port_mid_packet[port] = 1'b0;
  end else if (m_tvalid === 1'b1 && !$isunknown(m_tdest) && !$isunknown(m_tlast)) begin
    if (!port_mid_packet[m_tdest]) begin
      start_previous_qid[m_tdest] = start_qid[m_tdest];
      start_qid[m_tdest] = int'(m_tdata[47:32]);
      starts[m_tdest]++;
    end
    port_mid_packet[m_tdest] = !m_tlast;
  end

task automatic require_cmds();
  if (!cmds_built) fail("flush, delete and move are not built in this design");
endtask

function automatic int node_arg(int qid, int port, int cls);
  return qid | port << 16 | cls << 24;
endfunction

task automatic flush_queue(int qid);
  cmd_push(OP_FLUSH, node_arg(qid, 0, 0), cmd_arg1_value);
endtask

task automatic delete_queue(int qid);
  cmd_push(OP_DELETE, node_arg(qid, 0, 0), cmd_arg1_value);
  queue_port[qid] = -1;
  queue_class[qid] = -1;
endtask

task automatic move_queue(int qid, int port, int cls);
  cmd_push(OP_MOVE, node_arg(qid, port, cls), cmd_arg1_value);
  queue_port[qid] = port;
  queue_class[qid] = cls;
endtask

// Cycles from the push of a command until CMD_STATUS shows nothing pending
task automatic cmd_time(int opcode, int arg0, output longint cycles);
  longint start;
  int status;
  cmd_collect(0);
  cmd_push(opcode, arg0, cmd_arg1_value);
  start = cycle;
  do reg_read(REG_CMD_STATUS, status); while (status[4:0] != 0);
  cycles = cycle - start;
  cmd_collect(0);
endtask

task automatic send_burst(int qid, int iport, int prio, int count, int length);
  for (int index = 0; index < count; index++)
    offer(make_packet(qid, iport, prio, length < 0 ? random_length() : length, FAULT_NONE));
  wait_ingress_idle();
endtask

task automatic wait_drained();
  ready_all = 1'b1;
  while (gm_outstanding() != 0) @(posedge clk);
  wait_cycles(50);
  ready_all = 1'b0;
endtask

// Errors, then flushes and deletes of empty, head-of-class and jumbo-filled
// queues, and of queues receiving packets while the command runs
task automatic test_cmds();
  longint cycles;
  int flushed;
  int cells;
  int left;

  require_cmds();
  enable_ports(16'h000F);
  create_queue(10, 0, 1);
  create_queue(11, 1, 2);
  create_queue(12, 0, 1);
  create_queue(13, 2, 0);
  cmd_collect(0);

  // Each check in its order, and a move to the node the queue has
  phase = "command checks";
  cmd_push(OP_FLUSH, NUM_QUEUES, 0);
  cmd_push(OP_DELETE, 500 % NUM_QUEUES, 0);
  cmd_push(OP_FLUSH, 501 % NUM_QUEUES, 0);
  cmd_push(OP_MOVE, node_arg(502 % NUM_QUEUES, 1, 1), 0);
  cmd_push(OP_MOVE, node_arg(10, 16, 1), 0);
  cmd_push(OP_MOVE, node_arg(10, 1, 8), 0);
  cmd_push(OP_MOVE, node_arg(10, 9, 1), 0);
  cmd_push(OP_MOVE, node_arg(10, 0, 1), 0);
  cmd_push(OP_FLUSH, 13, 0);
  cmd_collect(0);
  if (cmd_failures != 7) tb_error($sformatf("%0d commands failed, expected 7", cmd_failures));

  // Flush, delete, flush and delete of an empty queue, then a create
  create_queue(14, 3, 3);
  flush_queue(14);
  delete_queue(14);
  flush_queue(14);
  delete_queue(14);
  create_queue(14, 3, 3);
  cmd_collect(0);
  if (cmd_failures != 9) tb_error($sformatf("%0d commands failed, expected 9", cmd_failures));

  // Jumbo packets behind a stalled port, then a flush: at most the eight
  // packets the port holds pending may still leave
  phase = "flush of jumbo packets";
  set_ready(0, READY_NEVER);
  send_burst(10, 0, 1, 50, MTU_BYTES);
  send_burst(12, 0, 1, 10, 1500);
  wait_cycles(200);
  flushed = gm_flushed();
  cells = gm_queue_cells(10);
  cmd_time(OP_FLUSH, 10, cycles);
  flushed = gm_flushed() - flushed;
  measured($sformatf("flush of %0d jumbo packets (%0d cells) took %0d cycles (bound 16 per cell plus 200 = %0d)",
                     flushed, cells, cycles, 16 * cells + 200));
  if (cycles > 16 * cells + 200) tb_error($sformatf("flush took %0d cycles", cycles));
  left = 50 - flushed;
  if (left > 8) tb_error($sformatf("%0d packets ahead of the flush were not discarded, at most 8 are pending", left));
  if (flushed == 0) tb_error("the flush discarded nothing");
  set_ready(0, READY_ALWAYS);
  wait_drained();

  // Flush of the queue at its class head while the port is sending
  phase = "flush at the class head";
  set_ready(0, READY_DUTY, 100);
  send_burst(10, 1, 1, 40, -1);
  send_burst(12, 1, 1, 40, -1);
  flush_queue(10);
  send_burst(10, 1, 1, 20, -1);
  cmd_collect(0);
  wait_drained();

  // Traffic to the queue in every cycle while it is flushed, then deleted
  phase = "commands under traffic";
  set_ready(1, READY_DUTY, 300);
  fork
    send_burst(11, 2, 2, 400, 300);
    begin
      wait_cycles(300);
      flush_queue(11);
      cmd_collect(0);
      wait_cycles(300);
      delete_queue(11);
      cmd_collect(0);
    end
  join
  wait_drained();
  send_burst(11, 2, 2, 10, 200);

  // A deleted queue comes back on another node
  phase = "create after delete";
  create_queue(11, 3, 4);
  cmd_collect(0);
  send_burst(11, 2, 2, 20, -1);
  delete_queue(12);
  delete_queue(13);
  cmd_collect(0);
  measured($sformatf("%0d packets discarded by flush and delete, %0d dropped for a disabled queue", gm_flushed(),
                     gm_dropped(ADM_DROP_DISABLED)));
endtask

// A move meeting an enqueue to the queue at every cycle offset, moves of a
// queue at its class head and with packets pending, and a move off a port
// that never sends
task automatic test_move();
  int ports[2] = '{4, 5};
  int classes[2] = '{2, 3};
  longint start;
  longint first_packets;

  require_cmds();
  set_ready(4, READY_DUTY, 400);
  set_ready(5, READY_DUTY, 400);
  enable_ports(16'h00F0);
  create_queue(20, 4, 2);
  create_queue(21, 4, 2);
  create_queue(22, 6, 2);
  cmd_collect(0);

  // Packets to queue 20 in nearly every cycle, and moves between two nodes
  // after a growing delay
  phase = "moves at every offset";
  fork
    begin
      for (int index = 0; index < 1200; index++)
        offer(make_packet(index % 5 == 4 ? 21 : 20, 0, 2, random_range(RNG_TEST, 64, 300), FAULT_NONE));
      stop_traffic = 1'b1;
    end
    begin
      int turn = 0;
      while (!stop_traffic) begin
        wait_cycles(turn % 24);
        move_queue(20, ports[(turn + 1) % 2], classes[(turn + 1) % 2]);
        cmd_collect(0);
        turn++;
      end
      measured($sformatf("%0d moves of queue 20 with packets arriving at every offset", turn));
    end
  join
  stop_traffic = 1'b0;
  wait_drained();

  // Old port never ready: the queue must migrate and send on the new port
  phase = "move off a stalled port";
  set_ready(6, READY_NEVER);
  set_ready(7, READY_ALWAYS);
  send_burst(22, 1, 2, 60, 1000);
  wait_cycles(200);
  first_packets = port_packets[7];
  move_queue(22, 7, 5);
  cmd_collect(0);
  start = cycle;
  while (port_packets[7] == first_packets && cycle - start < 20000) @(posedge clk);
  measured($sformatf("after the move off a port that never sends, the first packet left the new port %0d cycles after the completion was read",
                     cycle - start));
  if (port_packets[7] == first_packets) tb_error("queue 22 sent nothing on its new port");
  wait_cycles(2000);
  if (gm_queue_cells(22) > 8 * 8) tb_error($sformatf("queue 22 still holds %0d cells after its move", gm_queue_cells(22)));

  // And back, while the old port stays stalled
  move_queue(22, 6, 2);
  cmd_collect(0);
  set_ready(6, READY_ALWAYS);
  send_burst(22, 1, 2, 20, 500);
  wait_drained();
endtask

// Random command stream over 24 queues and random traffic
task automatic test_cmds_random();
  int queues[$];
  int live[int];
  int commands = 0;

  require_cmds();
  set_ready_random();
  ingress_gap_per_mille = 200;
  ingress_gap_max = 6;
  enable_ports(16'h0FFF);
  for (int index = 0; index < 24; index++) begin
    create_queue(700 + index, index % 12, index % NUM_CLASSES);
    queues.push_back(700 + index);
    live[700 + index] = 1;
    active_queues.push_back(700 + index);
  end
  cmd_collect(0);

  fork
    begin
      for (int index = 0; index < packet_count; index++)
        offer(make_packet(random_queue(), random_range(RNG_TEST, 0, NUM_PORTS - 1),
                          random_range(RNG_TEST, 0, NUM_CLASSES - 1), random_length(), FAULT_NONE));
      stop_traffic = 1'b1;
    end
    begin
      while (!stop_traffic) begin
        int qid = queues[random_range(RNG_TEST, 0, queues.size() - 1)];
        wait_cycles(random_range(RNG_TEST, 0, 300));
        case (random_range(RNG_TEST, 0, 9))
          0, 1, 2: flush_queue(qid);
          3, 4, 5: move_queue(qid, random_range(RNG_TEST, 0, 11), random_range(RNG_TEST, 0, NUM_CLASSES - 1));
          6: begin
            if (live[qid]) delete_queue(qid);
            else create_queue(qid, random_range(RNG_TEST, 0, 11), random_range(RNG_TEST, 0, NUM_CLASSES - 1));
            live[qid] = !live[qid];
          end
          7: cmd_push(OP_MODIFY, qid, random_range(RNG_TEST, 64, 2 * MTU_BYTES) | random_range(RNG_TEST, 0, 7) << 16);
          8: cmd_push(OP_MOVE, node_arg(qid, random_range(RNG_TEST, 12, 15), 0), cmd_arg1_value);
          default: flush_queue(random_range(RNG_TEST, 0, NUM_QUEUES - 1));
        endcase
        commands++;
        if (random_chance(RNG_TEST, 300)) cmd_collect(0);
      end
      cmd_collect(0);
      measured($sformatf("%0d random commands with %0d failures among %0d packets, %0d discarded by flush or delete",
                         commands, cmd_failures, packet_count, gm_flushed()));
    end
  join
endtask

// With the traffic drained, every cell must be back on the free lists and
// every count of the model at zero
task automatic check_idle_now(string where);
  int status;
  int waited = 0;
  wait_drained();
  do begin
    reg_read(REG_STATUS, status);
    waited++;
  end while (status[30:16] != NUM_CELLS && waited < 2000);
  if (status[30:16] != NUM_CELLS) tb_error($sformatf("%s: %0d free cells of %0d", where, status[30:16], NUM_CELLS));
  void'(gm_check_idle(cycle, status[30:16]));
endtask

// The last two copies of a multicast packet finish near one cycle, one at the
// egress of port 8 and one by a flush of the multicast queue of port 9. The
// flush moves by one cycle per step, and the release events of the two copies
// show on which side of the egress copy it fell.
task automatic test_mcast_flush();
  localparam int STEPS = 32;
  int flush_qid;
  int egress_qid;
  int gaps[2][STEPS];
  int flush_last = 0;
  int egress_last = 0;
  int adjacent = 0;
  int together = 0;
  int lengths[2] = '{64, 256};
  string line;

  require_cmds();
  require_mcast();
  enable_ports(16'h0300);
  create_mcast_queues();
  create_queue(30, 9, 1);
  cmd_collect(0);
  set_group(5, 'h0300);
  flush_qid = MCAST_QUEUE_BASE % NUM_QUEUES + 8 * 9;
  egress_qid = MCAST_QUEUE_BASE % NUM_QUEUES + 8 * 8;

  // Port 9 holds its eight pending packets from another queue, so the copies
  // to it stay in the queue until the flush
  set_ready(9, READY_NEVER);
  send_burst(30, 0, 1, 12, 2000);
  wait_cycles(200);
  for (int size = 0; size < 2; size++)
    for (int delay = 0; delay < STEPS; delay++) begin
      longint flush_count = queue_releases[flush_qid];
      longint egress_count = queue_releases[egress_qid];
      longint shared_count = shared_releases;
      int waited = 0;

      phase = $sformatf("packet of %0d bytes, flush delay %0d", lengths[size], delay);
      offer(make_mcast_packet(5, 0, 0, lengths[size]));
      wait_ingress_idle();
      wait_cycles(delay);
      flush_queue(flush_qid);
      cmd_collect(0);
      while ((queue_releases[flush_qid] == flush_count || queue_releases[egress_qid] == egress_count ||
              shared_releases == shared_count) && waited++ < 2000)
        @(posedge clk);
      if (waited >= 2000) begin
        tb_error($sformatf("%s: the releases of both copies and the shared release never came", phase));
        continue;
      end
      gaps[size][delay] = int'(queue_release_cycle[flush_qid] - queue_release_cycle[egress_qid]);
      if (gaps[size][delay] == 1 || gaps[size][delay] == -1) adjacent++;
      if (shared_release_qid == flush_qid) flush_last++;
      else if (shared_release_qid == egress_qid) egress_last++;
    end
  wait_drained();

  // Each step moves the flush by one cycle, so the gap grows by one, except
  // that a step at which both copies were done in one cycle cannot show a
  // gap of zero and repeats the gap of 1 or -1 of its neighbour
  for (int size = 0; size < 2; size++) begin
    line = "";
    for (int delay = 0; delay < STEPS; delay++) begin
      line = {line, $sformatf(" %0d", gaps[size][delay])};
      if (delay > 0 && gaps[size][delay] == gaps[size][delay-1] && (gaps[size][delay] == 1 || gaps[size][delay] == -1))
        together++;
    end
    measured($sformatf("%0d-byte packets, flush delayed 0 to %0d cycles: flushed copy released minus egress copy released, in cycles:%s",
                     lengths[size], STEPS - 1, line));
  end
  measured($sformatf("%0d of %0d flushes released next to the egress copy, %0d steps with both copies done in one cycle, shared release after the flushed copy %0d times and after the egress copy %0d times; %0d copies left, %0d flushed",
                     adjacent, 2 * STEPS, together, flush_last, egress_last, gm_mcast_copies(2), gm_mcast_copies(3)));
  if (flush_last == 0 || egress_last == 0)
    tb_error("the flush never crossed the egress of the other copy, so the two never finished together");
  if (adjacent == 0) tb_error("no flush was released next to the egress copy");
  if (together == 0) tb_error("no step had both copies done in one cycle");
  if (gm_mcast_copies(3) == 0) tb_error("no multicast copy was flushed");
endtask

// Random flush, delete and move of the multicast queues of priorities 0 to
// 3 while multicast and unicast traffic runs. The groups take ports 0 to 7,
// and the multicast queue of port p moves only between ports p and p + 8,
// so no two copies of one packet ever share a port and the egress tells
// them apart. Each run of 1,536 multicast packets differs in ingress port,
// priority and cells, which is all that a release names, so every release
// finds its own copy. A deleted queue is created again, on one of its two ports, by
// the next command that picks it.
//
// With +any_node every multicast queue takes part, and groups, ingress
// ports, priorities, lengths and the nodes of moves and creates are all
// random. Copies in flight can then be alike in everything a release names,
// and two copies of one packet can leave by one port.
task automatic test_mcast_cmds_random();
  int queues[$];
  bit deleted[int];
  int commands = 0;
  bit any_node = $test$plusargs("any_node");
  int member_ports = any_node ? 'hFFFF : 'hFF;
  int queue_ports = any_node ? NUM_PORTS : 8;
  int queue_prios = any_node ? NUM_CLASSES : 4;

  require_cmds();
  require_mcast();
  set_ready_random();
  ingress_gap_per_mille = 200;
  ingress_gap_max = 6;
  enable_ports('1);
  create_spread_queues(16);
  create_mcast_queues();
  for (int group = 1; group < 24; group++) begin
    int members = group == 1 ? member_ports : random_range(RNG_TEST, 1, member_ports);
    group_members[group] = members;
    set_group(group, members);
    mcast_groups.push_back(group);
  end
  for (int port = 0; port < queue_ports; port++)
    for (int prio = 0; prio < queue_prios; prio++) queues.push_back(MCAST_QUEUE_BASE % NUM_QUEUES + 8 * port + prio);

  fork
    begin
      int sent_mcast = 0;
      for (int index = 0; index < packet_count; index++) begin
        int iport = random_range(RNG_TEST, 0, NUM_PORTS - 1);
        bit mcast = random_chance(RNG_TEST, 700);
        if (mcast && any_node) begin
          offer(make_mcast_packet(random_group(), iport, random_range(RNG_TEST, 0, NUM_CLASSES - 1),
                                  random_length()));
        end else if (mcast) begin
          int cells = (sent_mcast / 64) % 24 + 1;
          offer(make_mcast_packet(random_group(), sent_mcast % 16, (sent_mcast / 16) % 4,
                                  random_range(RNG_TEST, 128 * cells - 64, 128 * cells)));
          sent_mcast++;
        end else
          offer(make_packet(random_queue(), iport, random_range(RNG_TEST, 0, NUM_CLASSES - 1), random_length(),
                            FAULT_NONE));
      end
      stop_traffic = 1'b1;
    end
    begin
      while (!stop_traffic) begin
        int qid = queues[random_range(RNG_TEST, 0, queues.size() - 1)];
        int port = any_node ? random_range(RNG_TEST, 0, NUM_PORTS - 1)
                            : (qid - MCAST_QUEUE_BASE % NUM_QUEUES) / 8 + 8 * random_range(RNG_TEST, 0, 1);
        wait_cycles(random_range(RNG_TEST, 0, 200));
        if (deleted.exists(qid) && deleted[qid]) begin
          create_queue(qid, port, random_range(RNG_TEST, 0, NUM_CLASSES - 1));
          deleted[qid] = 1'b0;
        end else begin
          case (random_range(RNG_TEST, 0, 9))
            0, 1, 2, 3: flush_queue(qid);
            4, 5, 6: move_queue(qid, port, random_range(RNG_TEST, 0, NUM_CLASSES - 1));
            default: begin
              delete_queue(qid);
              deleted[qid] = 1'b1;
            end
          endcase
        end
        commands++;
        if (random_chance(RNG_TEST, 300)) cmd_collect(0);
      end
      cmd_collect(0);
    end
  join

  mcast_drain_report();
  wait_drained();
  measured($sformatf("%0d random commands on multicast queues with %0d failures, %0d copies flushed",
                     commands, cmd_failures, gm_mcast_copies(3)));
  if (cmd_failures != 0) tb_error($sformatf("%0d commands failed", cmd_failures));
  if (gm_mcast_copies(3) == 0) tb_error("no multicast copy was flushed");
  if (stats_built) stats_check_idle(queues);
endtask

// A flush of a queue that holds nearly the whole buffer, while 64-byte
// packets at 200 Gb/s to the fifteen other ports keep the egress busy. The
// queue's priority is lossless in a pool of all but 512 cells, so no queue
// threshold stops it filling.
task automatic test_flush_full();
  localparam int FLUSH_QID = 60;
  localparam int FLUSH_PRIO = 1;
  localparam int LOSSY_CELLS = 512;
  longint cycles;
  longint start_beats;
  longint start_cycle;
  int flushed;
  int cells;
  int held;
  int bound;
  real beat_rate;

  require_cmds();
  reg_write(reg_prio(FLUSH_PRIO, PRIO_MAP), 1 | 'h100);
  reg_write(reg_pool_size(1), NUM_CELLS - LOSSY_CELLS);
  reg_write(reg_pool_size(0), LOSSY_CELLS);
  set_ready(0, READY_NEVER);
  enable_ports('1);
  create_queue(FLUSH_QID, 0, 1);
  for (int index = 0; index < 60; index++) begin
    create_queue(100 + index, 1 + index % (NUM_PORTS - 1), 0);
    active_queues.push_back(100 + index);
  end
  cmd_collect(0);

  phase = "filling the buffer";
  while (gm_queue_cells(FLUSH_QID) + 2 * MTU_CELLS <= NUM_CELLS - LOSSY_CELLS) begin
    offer(make_packet(FLUSH_QID, 0, FLUSH_PRIO, MTU_BYTES, FAULT_NONE));
    while (send_queue.size() != 0) @(posedge clk);
  end
  wait_ingress_idle();
  wait_cycles(200);

  ingress_bits_per_cycle = 200.0e9 / CLOCK_HZ;
  fork
    begin
      while (!stop_traffic) offer(make_packet(random_queue(), random_range(RNG_TEST, 0, NUM_PORTS - 1), 0, 64, FAULT_NONE));
    end
    begin
      phase = "flush under 64-byte traffic";
      wait_cycles(2000);
      flushed = gm_flushed();
      cells = gm_queue_cells(FLUSH_QID);
      held = NUM_CELLS - gm_expected_free_cells();
      start_beats = egress_beats;
      start_cycle = cycle;
      cmd_time(OP_FLUSH, FLUSH_QID, cycles);
      beat_rate = real'(egress_beats - start_beats) / (cycle - start_cycle);
      flushed = gm_flushed() - flushed;
      stop_traffic = 1'b1;
    end
  join
  stop_traffic = 1'b0;
  ingress_bits_per_cycle = 0.0;

  bound = 16 * flushed * MTU_CELLS + 200;
  measured($sformatf("flush of %0d jumbo packets (%0d cells; the queue held %0d and the buffer %0d of %0d) with 64-byte packets at 200 Gb/s on 15 ports, %.3f egress beats per cycle: %0d cycles (bound 16 per cell plus 200 = %0d)",
                     flushed, flushed * MTU_CELLS, cells, held, NUM_CELLS, beat_rate, cycles, bound));
  if (cycles > bound) tb_error($sformatf("the flush took %0d cycles, above its bound of %0d", cycles, bound));
  if (flushed < cells / MTU_CELLS - 8) tb_error($sformatf("the flush discarded only %0d packets", flushed));
  if (beat_rate < 1.0 - 1.0 / 12 - 1.0 / 16) tb_error($sformatf("the egress carried %.3f beats per cycle during the flush", beat_rate));
  set_ready(0, READY_ALWAYS);
endtask

// Flush of a backlog of 64-byte packets while every cycle brings a counted
// drop: 64-byte packets to a queue that was never created arrive at one per
// cycle. The flush must still count every discarded packet and end within
// its bound.
longint counted_drops;

always @(posedge clk)
  if (rst_n && occ_adm_valid === 1'b1 && !adm_admitted(occ_adm.verdict.code)) counted_drops++;

task automatic test_flush_drops();
  localparam int FLUSH_QID = 60;
  localparam int DEAD_QID = 61;
  localparam int BACKLOG = 2000;
  longint cycles;
  longint start_cycle;
  longint start_drops;
  int flushed;
  int held;
  int bound;
  real drop_rate;
  int queues[$];

  require_cmds();
  set_ready(0, READY_NEVER);
  enable_ports('1);
  create_queue(FLUSH_QID, 0, 1);
  cmd_collect(0);

  phase = "backlog";
  send_burst(FLUSH_QID, 0, 1, BACKLOG, 64);
  wait_cycles(200);

  fork
    begin
      while (!stop_traffic) offer(make_packet(DEAD_QID, random_range(RNG_TEST, 0, NUM_PORTS - 1), 0, 64, FAULT_NONE));
    end
    begin
      phase = "flush under continuous drops";
      wait_cycles(500);
      flushed = gm_flushed();
      held = gm_queue_cells(FLUSH_QID);
      start_cycle = cycle;
      start_drops = counted_drops;
      cmd_time(OP_FLUSH, FLUSH_QID, cycles);
      drop_rate = real'(counted_drops - start_drops) / (cycle - start_cycle);
      flushed = gm_flushed() - flushed;
      stop_traffic = 1'b1;
    end
  join
  stop_traffic = 1'b0;
  wait_ingress_idle();

  bound = 16 * flushed + 200;
  measured($sformatf("flush of %0d 64-byte packets with a counted drop in %.3f of the cycles: %0d cycles (bound 16 per cell plus 200 = %0d)",
                     flushed, drop_rate, cycles, bound));
  // Up to eight packets wait at the stalled port's egress and are not flushed
  if (flushed < held - 8) tb_error($sformatf("the flush discarded %0d packets of the %0d queued", flushed, held));
  if (cycles > bound) tb_error($sformatf("the flush took %0d cycles, above its bound of %0d", cycles, bound));
  if (drop_rate < 0.8) tb_error($sformatf("counted drops came in only %.3f of the cycles", drop_rate));
  set_ready(0, READY_ALWAYS);
  wait_drained();
  queues.push_back(FLUSH_QID);
  queues.push_back(DEAD_QID);
  stats_check_idle(queues);
endtask

// Migration visits seen in the queue stage. For each node that holds moved
// queues we count the cycles since its last visit, and the most such nodes
// at once over that time. A netlist has no such names, so the gate-level
// run leaves it out.
localparam int VISIT_SPACING = 32;
bit visit_watch;
longint visit_since[NUM_NODES];
int visit_nodes_most[NUM_NODES];
longint visit_worst;
int visit_worst_nodes;
int visits_seen;
longint visit_held_cycles;
int visit_nodes_now;
int visit_nodes_peak;
int visit_moved_now;

`ifndef GTM_NETLIST
always @(posedge clk) begin
  if (visit_watch) begin
    logic [NUM_NODES-1:0] held;
    int nodes;
    held = dut.u_sched.u_queue_sched.u_visit.moved_held_r;
    nodes = $countones(held);
    visit_nodes_now = nodes;
    if (nodes > visit_nodes_peak) visit_nodes_peak = nodes;
    visit_moved_now = $countones(dut.u_sched.u_queue_sched.u_visit.moved_r);
    if (nodes > 0) visit_held_cycles++;
    for (int node = 0; node < NUM_NODES; node++)
      if (held[node]) begin
        visit_since[node]++;
        if (nodes > visit_nodes_most[node]) visit_nodes_most[node] = nodes;
      end else begin
        visit_since[node] = 0;
        visit_nodes_most[node] = 0;
      end
    if (dut.u_sched.u_queue_sched.u_visit.visit_taken) begin
      int node;
      node = int'(dut.u_sched.u_queue_sched.u_visit.visit_node_r);
      visits_seen++;
      if (held[node]) begin
        if (visit_since[node] > visit_worst) begin
          visit_worst = visit_since[node];
          visit_worst_nodes = visit_nodes_most[node];
        end
        if (visit_since[node] > VISIT_SPACING * visit_nodes_most[node] + 4)
          tb_error($sformatf("node %0d visited %0d cycles after its last visit, with up to %0d nodes holding moved queues (bound %0d)",
                             node, visit_since[node], visit_nodes_most[node],
                             VISIT_SPACING * visit_nodes_most[node] + 4));
        visit_since[node] = 0;
        visit_nodes_most[node] = nodes;
      end
    end
  end
end
`endif

// Migration visits under many moved classes. Port 15 is disabled, and each
// of its eight classes holds 32 queues with packets. All 256 are moved to the
// other ports while those run back-to-back 64-byte traffic from a backlog,
// so the eight nodes of port 15 hold moved queues that no pick can reach and
// migrate only by visits. Every visit of such a node must come within the
// bound for the number of nodes that hold moved queues, and the other ports
// must carry nearly what they carry without the moves: the visits take free
// decision slots and hold the picks for one slot at most every 32 cycles.
task automatic test_move_visits();
  localparam int DISABLED = 15;
  localparam int PER_CLASS = 32;
  localparam int FIRST_MOVED = 1000;
  int window = 4000;
  int stall = 1500;
  int unshaped[$];
  real alone[3];
  real beside[3];
  int moved_at_end;

  require_cmds();
  void'($value$plusargs("window=%d", window));
  enable_ports(16'h7FFF);
  for (int port = 0; port < DISABLED; port++)
    for (int cls = 0; cls < 2; cls++) begin
      create_queue(400 + 2 * port + cls, port, cls);
      unshaped.push_back(400 + 2 * port + cls);
    end
  for (int cls = 0; cls < NUM_CLASSES; cls++)
    for (int index = 0; index < PER_CLASS; index++) create_queue(FIRST_MOVED + PER_CLASS * cls + index, DISABLED, cls);
  cmd_collect(0);
  for (int index = 0; index < NUM_CLASSES * PER_CLASS; index++)
    for (int count = 0; count < 2; count++)
      offer(make_packet(FIRST_MOVED + index, 0, 0, 64, FAULT_NONE));
  wait_ingress_idle();

  for (int run = 0; run < 2; run++) begin
    stop_traffic = 1'b0;
    fork
      begin
        while (!stop_traffic)
          offer(make_packet(unshaped[random_range(RNG_TEST, 0, unshaped.size() - 1)],
                            random_range(RNG_TEST, 0, DISABLED - 1), 0, 64, FAULT_NONE));
      end
      begin
        phase = run ? "other ports beside the visits" : "other ports alone";
        set_ready_all(READY_NEVER);
        wait_cycles(stall);
        set_ready_all(READY_ALWAYS);
        wait_cycles(200);
        if (run) begin
          visit_watch = 1'b1;
          fork
            for (int index = 0; index < PER_CLASS; index++)
              for (int cls = 0; cls < NUM_CLASSES; cls++)
                move_queue(FIRST_MOVED + PER_CLASS * cls + index, (PER_CLASS * cls + index) % DISABLED, cls);
            begin
              wait (visit_nodes_now != 0);
              visit_held_cycles = 0;
              measure_rates(window, beside);
            end
          join
          if (visit_held_cycles < window) tb_error($sformatf("moved queues were held in only %0d of %0d cycles",
                                                             visit_held_cycles, window));
          cmd_collect(0);
        end else begin
          measure_rates(window, alone);
        end
        stop_traffic = 1'b1;
      end
    join
    // The queues of the disabled port keep their packets until they move
    if (run) begin
      wait_drained();
    end else begin
      bit full;
      do begin
        wait_cycles(10);
        full = 1'b0;
        foreach (unshaped[index]) if (gm_queue_cells(unshaped[index]) > 0) full = 1'b1;
      end while (full);
    end
  end

  wait_cycles(2);
  moved_at_end = visit_moved_now;
  visit_watch = 1'b0;
  if (moved_at_end != 0) tb_error($sformatf("%0d queues still marked moved after the drain", moved_at_end));
  if (visits_seen < NUM_CLASSES * PER_CLASS)
    tb_error($sformatf("%0d visits for %0d moved queues", visits_seen, NUM_CLASSES * PER_CLASS));
  if (visit_nodes_peak < NUM_CLASSES)
    tb_error($sformatf("at most %0d nodes held moved queues at once", visit_nodes_peak));
  measured($sformatf("%0d queues of the eight classes of disabled port %0d moved, up to %0d nodes holding moved queues at once: %0d visits, the longest wait of a node for its visit %0d cycles with up to %0d such nodes (bound %0d)",
                     NUM_CLASSES * PER_CLASS, DISABLED, visit_nodes_peak, visits_seen, visit_worst,
                     visit_worst_nodes, VISIT_SPACING * visit_worst_nodes + 4));
  measured($sformatf("other ports over %0d cycles of 64-byte traffic from a backlog: %.4f packets per cycle alone, %.4f beside the visits (bound %.4f)",
                     window, alone[2], beside[2], alone[2] - 1.0 / VISIT_SPACING));
  if (beside[2] < alone[2] - 1.0 / VISIT_SPACING)
    tb_error($sformatf("the other ports carried %.4f packets per cycle beside the visits against %.4f alone",
                       beside[2], alone[2]));
endtask

// Queue moves at the edges of the scheduler: a move meeting an enqueue at
// each cycle offset, moves at the first and second packet of a visit, moves
// off a paused and off a shaped-out class, and a move and back
task automatic test_move_edges();
  int moves[3];
  int other;
  longint start;
  int node_port[2] = '{4, 5};
  int node_class[2] = '{2, 3};

  require_cmds();
  set_ready(4, READY_ALWAYS);
  set_ready(5, READY_ALWAYS);
  enable_ports(16'h03F0);
  create_queue(40, 4, 2);
  create_queue(41, 4, 2, 3000);
  create_queue(42, 4, 2, 3000);
  create_queue(43, 5, 3, 3000);
  cmd_collect(0);

  // The first beat of one packet to queue 40 falls from about 10 cycles
  // before to 14 after the write that pushes the move, with the queue empty
  // and then with a backlog behind slow ports
  for (int backlog = 0; backlog < 2; backlog++) begin
    if (backlog) begin
      set_ready(4, READY_DUTY, 100);
      set_ready(5, READY_DUTY, 100);
    end
    for (int offset = 0; offset < 25; offset++) begin
      int to = (offset + backlog) % 2;
      phase = $sformatf("move meeting an enqueue, offset %0d, backlog %0d", offset, backlog);
      if (backlog) send_burst(40, 2, 2, 4, 400);
      fork
        begin
          wait_cycles(offset);
          offer(make_packet(40, 1, 2, random_range(RNG_TEST, 64, 300), FAULT_NONE));
        end
        move_queue(40, node_port[to], node_class[to]);
      join
      cmd_collect(0);
      wait_drained();
    end
  end

  // Moves of queue 41 at the first beat of a packet of its visit, at the
  // first beat of the second packet of a visit, and at random times, while
  // both nodes stay backlogged
  phase = "moves within visits";
  set_ready(4, READY_DUTY, 300);
  set_ready(5, READY_DUTY, 300);
  fork
    keep_backlogged(41, 3, 2, 64, 1500, 48);
    keep_backlogged(42, 4, 2, 64, 1500, 48);
    keep_backlogged(43, 5, 3, 64, 1500, 48);
    begin
      for (int turn = 0; turn < 60; turn++) begin
        int kind = turn % 3;
        int port = queue_port[41];
        int waited = 0;
        if (kind == 2) begin
          wait_cycles(random_range(RNG_TEST, 0, 200));
        end else begin
          longint seen = starts[port];
          while (waited++ < 5000 && !(starts[port] != seen && start_qid[port] == 41 &&
                                       (kind == 0 || start_previous_qid[port] == 41))) @(posedge clk);
        end
        if (waited < 5000) moves[kind]++;
        other = queue_port[41] == 4 ? 1 : 0;
        move_queue(41, node_port[other], node_class[other]);
        cmd_collect(0);
      end
      stop_traffic = 1'b1;
    end
  join
  stop_traffic = 1'b0;
  backlog_members = 0;
  backlog_turn = 0;
  measured($sformatf("moves of a backlogged queue: %0d at a packet's first beat, %0d at the second packet of a visit, %0d at random times",
                     moves[0], moves[1], moves[2]));
  if (moves[0] < 10 || moves[1] < 5) tb_error("too few moves met the queue's own packets at the egress");
  wait_drained();

  // Class 3 of port 6 paused while class 1 keeps the port busy, with three
  // backlogged queues in class 3. The middle one is moved to port 7, and
  // the last one is moved there and back at once.
  phase = "move off a paused class";
  set_ready(6, READY_ALWAYS);
  set_ready(7, READY_ALWAYS);
  create_queue(45, 6, 1);
  create_queue(46, 6, 3);
  create_queue(47, 6, 3);
  create_queue(48, 6, 3);
  cmd_collect(0);
  pfc_send(6, 8'h08, 65535);
  wait_cycles(20);
  send_burst(46, 6, 3, 6, 1000);
  send_burst(47, 6, 3, 6, 1000);
  send_burst(48, 6, 3, 6, 1000);
  fork
    keep_backlogged(45, 7, 1, 64, 256, 64);
    begin
      int waited = 0;
      wait_cycles(500);
      start = cycle;
      move_queue(47, 7, 3);
      cmd_collect(0);
      while (port_packets[7] == 0 && waited++ < 20000) @(posedge clk);
      measured($sformatf("move off a paused class with one queue ahead: the first packet left the new port %0d cycles after the push (joined within (32 x 1 + 4) x 2 + 20 = 92 cycles of the move by the specification)",
                         cycle - start));
      if (port_packets[7] == 0 || cycle - start > 92 + 300)
        tb_error($sformatf("queue 47 sent nothing on its new port within %0d cycles", cycle - start));
      move_queue(48, 7, 3);
      move_queue(48, 6, 3);
      cmd_collect(0);
      send_burst(48, 6, 3, 4, 500);
      wait_cycles(1000);
      if (gm_queue_cells(47) != 0) tb_error($sformatf("queue 47 still holds %0d cells on its new port", gm_queue_cells(47)));
      stop_traffic = 1'b1;
    end
  join
  stop_traffic = 1'b0;
  backlog_members = 0;
  backlog_turn = 0;
  pfc_send(6, 8'h08, 0);
  wait_drained();

  // Class 4 of port 8 is shaped out by an excess rate of 1 Mb/s
  phase = "move off a shaped-out class";
  gm_shape_built(1);
  set_ready(8, READY_ALWAYS);
  set_ready(9, READY_ALWAYS);
  create_queue(49, 8, 4);
  create_queue(50, 8, 4);
  set_shaper(SHAPER_EIR, 0, 8, 4, 4934, 2000);
  cmd_collect(0);
  send_burst(49, 8, 4, 8, 1000);
  send_burst(50, 8, 4, 16, 1000);
  wait_cycles(2000);
  if (gm_queue_cells(50) == 0) tb_error("queue 50 sent every packet from its shaped class");
  start = cycle;
  move_queue(50, 9, 4);
  cmd_collect(0);
  while (gm_queue_cells(50) != 0 && cycle - start < 20000) @(posedge clk);
  measured($sformatf("move off a shaped-out class: the queue was empty on its new port %0d cycles after the push",
                     cycle - start));
  if (gm_queue_cells(50) != 0) tb_error("queue 50 never left its shaped-out class");
  set_shaper(SHAPER_EIR, 0, 8, 4, 0, 0, 1'b0);
  cmd_collect(0);
endtask

// Deletes and flushes of backlogged queues at their class head while packets
// arrive, commands pushed back to back, and flushes around the last packet of
// a queue, each phase ending with every cell back
task automatic test_cmds_edges();
  int kept = 0;

  require_cmds();
  enable_ports(16'h1C00);
  create_queue(70, 10, 2);
  create_queue(71, 10, 2);
  create_queue(72, 12, 0);
  cmd_collect(0);

  // Queue 70 sends jumbo packets at the head of its class beside queue 71
  // while packets to both keep coming, and is deleted
  phase = "delete at the class head under traffic";
  set_ready(10, READY_DUTY, 300);
  send_burst(70, 0, 2, 20, MTU_BYTES);
  send_burst(71, 0, 2, 20, -1);
  fork
    for (int index = 0; index < 120; index++)
      offer(make_packet(index % 2 ? 71 : 70, 1, 2, index % 4 == 0 ? MTU_BYTES : random_length(), FAULT_NONE));
    begin
      wait_cycles(400);
      delete_queue(70);
      cmd_collect(0);
    end
  join
  send_burst(70, 1, 2, 10, 500);
  check_idle_now("after the delete at the class head");

  // Back to back, without reading completions: a create on a stalled port,
  // a jumbo backlog, two flushes while packets arrive, a delete and a create
  phase = "commands back to back";
  set_ready(11, READY_NEVER);
  create_queue(70, 11, 5);
  cmd_collect(0);
  send_burst(70, 2, 5, 30, MTU_BYTES);
  fork
    for (int index = 0; index < 40; index++) offer(make_packet(70, 2, 5, index % 2 ? MTU_BYTES : 200, FAULT_NONE));
    begin
      wait_cycles(100);
      flush_queue(70);
      wait_cycles(50);
      flush_queue(70);
      delete_queue(70);
      create_queue(70, 10, 6);
      cmd_collect(0);
    end
  join
  send_burst(70, 2, 6, 10, 300);
  set_ready(11, READY_ALWAYS);
  check_idle_now("after the commands back to back");

  // A flush pushed 0 to 23 cycles after the only packet of queue 72 was
  // offered: the packet either leaves or is discarded
  phase = "flush around the last packet";
  set_ready(12, READY_ALWAYS);
  for (int delay = 0; delay < 24; delay++) begin
    int received = gm_received();
    offer(make_packet(72, 3, 0, delay % 2 ? 64 : 3000, FAULT_NONE));
    wait_cycles(delay);
    flush_queue(72);
    cmd_collect(0);
    wait_drained();
    kept += gm_received() - received;
  end
  delete_queue(72);
  cmd_collect(0);
  check_idle_now("after the flushes around the last packet");
  measured($sformatf("%0d packets discarded by flush and delete, %0d dropped for a disabled queue, %0d of 24 lone packets left before their flush",
                     gm_flushed(), gm_dropped(ADM_DROP_DISABLED), kept));
endtask
