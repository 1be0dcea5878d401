// Queue command tests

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

// The last two copies of a multicast packet finish near one cycle, one at the
// egress of port 8 and one by a flush of the multicast queue of port 9, over
// a sweep of the flush's delay
task automatic test_mcast_flush();
  int flush_qid;

  require_cmds();
  require_mcast();
  enable_ports(16'h0300);
  create_mcast_queues();
  create_queue(30, 9, 1);
  cmd_collect(0);
  set_group(5, 'h0300);
  flush_qid = MCAST_QUEUE_BASE % NUM_QUEUES + 8 * 9 + 0;

  // Port 9 holds its eight pending packets from another queue, so the copies
  // to it stay in the queue until the flush
  set_ready(9, READY_NEVER);
  send_burst(30, 0, 1, 12, 2000);
  for (int delay = 0; delay < 48; delay++) begin
    phase = $sformatf("packet %0d of the flush sweep", delay);
    offer(make_mcast_packet(5, 0, 0, 64 + 64 * (delay % 3)));
    wait_ingress_idle();
    wait_cycles(delay % 24);
    phase = $sformatf("flush %0d of the sweep", delay);
    flush_queue(flush_qid);
    cmd_collect(0);
  end
  wait_drained();
  measured($sformatf("48 packets to ports 8 and 9 with the copy to port 9 flushed: %0d copies left, %0d flushed",
                     gm_mcast_copies(2), gm_mcast_copies(3)));
  if (gm_mcast_copies(3) == 0) tb_error("no multicast copy was flushed");
endtask
