// Multicast tests

localparam int MCAST_QUEUE_BASE = 2048;
localparam int LOSSLESS_PRIO = 6;

int mcast_groups[$];
int group_members[1024];
longint lossless_drops;
longint decisions_mcast;
longint mcast_disabled_drops;

// Lossless drops as the event port reports them, apart from the model
always @(posedge clk)
  if (rst_n && occ_adm_valid === 1'b1 && occ_adm.req.prio == prio_t'(LOSSLESS_PRIO)
      && !adm_admitted(occ_adm.verdict.code) && occ_adm.verdict.code != ADM_DROP_DISABLED)
    lossless_drops++;

always @(posedge clk) if (rst_n && occ_adm_valid === 1'b1 && occ_adm.req.mcast) decisions_mcast++;

// Copies done per multicast queue, from the queue releases
longint mcast_copies_done[MAX_QUEUES];

always @(posedge clk)
  if (rst_n && occ_rel_valid === 1'b1 && occ_rel.rel_queue && occ_rel.qid >= MCAST_QUEUE_BASE % NUM_QUEUES)
    mcast_copies_done[occ_rel.qid]++;

// Lossless admissions, and those into headroom
longint lossless_admits;
longint lossless_headroom_admits;

always @(posedge clk)
  if (rst_n && occ_adm_valid === 1'b1 && occ_adm.req.prio == prio_t'(LOSSLESS_PRIO)
      && adm_admitted(occ_adm.verdict.code)) begin
    lossless_admits++;
    if (occ_adm.verdict.headroom) lossless_headroom_admits++;
  end

function automatic int count_members(int members);
  int count = 0;
  for (int port = 0; port < NUM_PORTS; port++) count += members >> port & 1;
  return count;
endfunction

// Multicast queue 2048 + 8p + c on port p, class c, for every priority c
task automatic create_mcast_queues(int profile_high = 0);
  for (int port = 0; port < NUM_PORTS; port++)
    for (int prio = 0; prio < NUM_CLASSES; prio++) begin
      int qid = MCAST_QUEUE_BASE % NUM_QUEUES + 8 * port + prio;
      create_queue(qid, port, prio, MTU_BYTES, port >= 8 ? profile_high : 0);
      set_mcast_queue(port, prio, qid);
    end
  cmd_collect(0);
endtask

// Group 0 is empty, group 1 has every port, group 2 one port, and the rest
// 1 to 16 random members
task automatic create_groups(int count);
  for (int group = 0; group < count; group++) begin
    int members;
    case (group)
      0: members = 0;
      1: members = 'hFFFF;
      2: members = 1 << random_range(RNG_TEST, 0, NUM_PORTS - 1);
      default: begin
        int size = random_range(RNG_TEST, 1, NUM_PORTS);
        members = 0;
        while (count_members(members) < size) members |= 1 << random_range(RNG_TEST, 0, NUM_PORTS - 1);
      end
    endcase
    group_members[group] = members;
    set_group(group, members);
    if (group != 0) mcast_groups.push_back(group);
  end
endtask

function automatic packet_t make_mcast_packet(int group, int iport, int prio, int length);
  return make_packet(group, iport, prio, length, FAULT_MCAST);
endfunction

function automatic int random_group();
  return mcast_groups[random_range(RNG_TEST, 0, mcast_groups.size() - 1)];
endfunction

task automatic require_mcast();
  if (!mcast_built) fail("multicast is not built in this design");
endtask

// Drain and report the copies before the common end-of-test checks
task automatic mcast_drain_report();
  phase = "draining the traffic";
  wait_ingress_idle();
  ready_all = 1'b1;
  while (gm_outstanding() != 0) @(posedge clk);
  measured($sformatf("%0d multicast copies admitted, %0d dropped, %0d left, %0d multicast decisions",
                     gm_mcast_copies(0), gm_mcast_copies(1), gm_mcast_copies(2), decisions_mcast));
endtask

// Random mix of unicast and multicast with random ready at every port
task automatic test_mcast();
  require_mcast();
  set_ready_random();
  ingress_gap_per_mille = 200;
  ingress_gap_max = 10;
  ingress_stall_per_mille = 30;
  enable_ports('1);
  create_spread_queues(32);
  create_mcast_queues(2);
  reg_write(reg_profile_alpha(2), 4);
  create_groups(40);

  for (int index = 0; index < packet_count; index++) begin
    int iport = random_range(RNG_TEST, 0, NUM_PORTS - 1);
    int prio = random_range(RNG_TEST, 0, NUM_CLASSES - 1);
    if (random_chance(RNG_TEST, 20)) offer(make_mcast_packet(0, iport, prio, random_length()));
    else if (random_chance(RNG_TEST, 400)) offer(make_mcast_packet(random_group(), iport, prio, random_length()));
    else offer(make_packet(random_queue(), iport, prio, random_length(), FAULT_NONE));
  end
  mcast_drain_report();
  if (gm_mcast_copies(2) == 0 || gm_mcast_copies(4) == 0) tb_error("no copy left, or no packet went to the empty group");
endtask

// Copies per cycle with back-to-back 64-byte multicast to all 16 ports and
// every port ready, then one such packet among 31 unicast packets
task automatic test_mcast_rate();
  int window = 20000;
  longint start_cycle, start_packets, start_decisions, start_egress;
  real packets_rate, copies_rate, carried, mixed_rate, expected_mixed;
  int packets;

  require_mcast();
  enable_ports('1);
  create_spread_queues(64);
  create_mcast_queues();
  create_groups(3);

  fork
    begin
      int turn = 0;
      while (!stop_traffic) begin
        if (phase == "mixed" && turn % 32 != 0)
          offer(make_packet(random_queue(), random_range(RNG_TEST, 0, NUM_PORTS - 1), 0, 64, FAULT_NONE));
        else
          offer(make_mcast_packet(1, random_range(RNG_TEST, 0, NUM_PORTS - 1), 0, 64));
        turn++;
      end
    end
    begin
      phase = "multicast only";
      wait_cycles(2000);
      start_cycle = cycle;
      start_packets = ingress_packets;
      start_decisions = adm_events;
      start_egress = egress_bytes;
      wait_cycles(window);
      packets = int'(ingress_packets - start_packets);
      packets_rate = real'(packets) / (cycle - start_cycle);
      copies_rate = real'(adm_events - start_decisions) / (cycle - start_cycle);
      carried = gbps(egress_bytes - start_egress, cycle - start_cycle);
      phase = "mixed";
      wait_cycles(2000);
      start_cycle = cycle;
      start_packets = ingress_packets;
      wait_cycles(4000);
      mixed_rate = real'(ingress_packets - start_packets) / (cycle - start_cycle);
      stop_traffic = 1'b1;
    end
  join

  // A multicast packet to 16 ports holds the packets behind it for about
  // n + 10 cycles
  expected_mixed = 32.0 / (31.0 + 16.0 + 10.0);
  measured($sformatf("%0d cycles of 64-byte multicast to 16 ports: %.4f packets/cycle, %.3f copies/cycle (target one packet in 16 cycles, one copy per cycle), carried %.2f Gb/s (target 200)",
                     window, packets_rate, copies_rate, carried));
  measured($sformatf("4000 cycles with one such packet in 32: %.4f packets/cycle at the ingress (%.4f with unicast at one per cycle and 26 cycles per multicast packet)",
                     mixed_rate, expected_mixed));
  // One packet at either end of the window may fall outside it
  if (packets < window / 16 - 1)
    tb_error($sformatf("multicast to 16 ports took %.4f packets/cycle, target 1/16", packets_rate));
  if (copies_rate < 1.0 - 16.0 / window) tb_error($sformatf("copies entered at %.3f per cycle, target 1", copies_rate));
  // The packets in flight at either end of the window are worth well under
  // 0.5 % of it
  if (carried < 200.0 * 0.995) tb_error($sformatf("carried %.2f Gb/s, target 200", carried));
  if (mixed_rate < 0.95 * expected_mixed) tb_error($sformatf("unicast between multicast packets took %.4f packets/cycle", mixed_rate));
  mcast_drain_report();
endtask

// Unicast and multicast of random lengths whose copies add up to 200 Gb/s at
// the egress, with every port ready. The driver charges a multicast packet
// once per member, and no admissible packet may drop. Multicast packets are
// kept under 1,600 bytes, so that the copies in flight at either end of the
// window stay well under 0.5 % of it.
task automatic test_mcast_mixed();
  int window = 400000;
  longint start_cycle, start_egress, start_ingress;
  real offered, carried;

  void'($value$plusargs("window=%d", window));
  require_mcast();
  enable_ports('1);
  create_spread_queues(256);
  create_mcast_queues();
  create_groups(40);
  ingress_bits_per_cycle = 200.0e9 / CLOCK_HZ;

  fork
    begin
      while (!stop_traffic) begin
        int iport = random_range(RNG_TEST, 0, NUM_PORTS - 1);
        int prio = random_range(RNG_TEST, 0, NUM_CLASSES - 1);
        if (random_chance(RNG_TEST, 250)) begin
          int group = random_group();
          packet_t packet = make_mcast_packet(group, iport, prio, random_range(RNG_TEST, 64, 1600));
          packet.copies = count_members(group_members[group]);
          offer(packet);
        end else begin
          offer(make_packet(random_queue(), iport, prio, random_range(RNG_TEST, 64, MTU_BYTES), FAULT_NONE));
        end
      end
    end
    begin
      phase = "mixed traffic at 200 Gb/s";
      wait_cycles(20000);
      start_cycle = cycle;
      start_ingress = ingress_bytes;
      start_egress = egress_bytes;
      wait_cycles(window);
      offered = gbps(ingress_bytes - start_ingress, cycle - start_cycle);
      carried = gbps(egress_bytes - start_egress, cycle - start_cycle);
      stop_traffic = 1'b1;
    end
  join
  ingress_bits_per_cycle = 0.0;

  measured($sformatf("%0d cycles: %.2f Gb/s taken at the ingress, copies carried %.2f Gb/s (target 200), %0d drops",
                     window, offered, carried, gm_dropped(-1)));
  if (gm_dropped(-1) != 0) tb_error($sformatf("%0d admissible packets or copies dropped", gm_dropped(-1)));
  if (carried < 200.0 * 0.995) tb_error($sformatf("carried %.2f Gb/s, target 200", carried));
  mcast_drain_report();
endtask

// Multicast queue entries start disabled, so copies for them are dropped as
// arrivals to a disabled queue. Enabling a queue that another port's enabled
// entry holds at the same priority is refused and changes nothing, while a
// disabled entry holds no queue. Copies then still go to one queue per port.
always @(posedge clk)
  if (rst_n && occ_adm_valid === 1'b1 && occ_adm.req.mcast && occ_adm.verdict.code == ADM_DROP_DISABLED)
    mcast_disabled_drops++;

task automatic test_mcast_mapping();
  int rdata;
  bit slverr;
  int queue_of[NUM_PORTS];
  longint releases[NUM_PORTS];
  longint disabled_before;
  longint value;
  int drop_count;
  int drop_count_after;
  int unset_packets = 8;
  int unset_prio = 2;
  int shared_queue;

  require_mcast();
  enable_ports('1);

  // Copies of entries never set, while queue 0 is live on the priority's class
  phase = "entries after reset";
  for (int port = 0; port < NUM_PORTS; port++)
    for (int prio = 0; prio < NUM_CLASSES; prio++)
      reg_expect(REG_MCAST_QUEUE + 32 * port + 4 * prio, 0, $sformatf("MCAST_QUEUE[%0d][%0d] after reset", port, prio));
  create_queue(0, 0, unset_prio);
  cmd_collect(0);
  create_groups(3);
  reg_read(REG_DROP_COUNT, drop_count);
  disabled_before = mcast_disabled_drops;
  for (int index = 0; index < unset_packets; index++) offer(make_mcast_packet(1, index, unset_prio, 64));
  wait_ingress_idle();
  while (gm_outstanding() != 0) @(posedge clk);
  wait_cycles(100);
  if (gm_mcast_copies(0) != 0) tb_error($sformatf("%0d copies of unset entries were admitted", gm_mcast_copies(0)));
  if (mcast_disabled_drops - disabled_before != NUM_PORTS * unset_packets)
    tb_error($sformatf("%0d copies of %0d packets to 16 unset entries dropped as disabled, expected %0d",
                       mcast_disabled_drops - disabled_before, unset_packets, NUM_PORTS * unset_packets));
  reg_read(REG_DROP_COUNT, drop_count_after);
  if (drop_count_after - drop_count != NUM_PORTS * unset_packets)
    tb_error($sformatf("DROP_COUNT rose by %0d for %0d copies of unset entries", drop_count_after - drop_count,
                       NUM_PORTS * unset_packets));
  if (stats_built) begin
    stats_read(0, 2, 1'b0, value);
    if (value != 0) tb_error($sformatf("queue 0 counts %0d drops of copies of unset entries", value));
  end
  measured($sformatf("%0d packets to 16 unset entries: %0d copies admitted, %0d dropped as disabled, DROP_COUNT up by %0d",
                     unset_packets, gm_mcast_copies(0), mcast_disabled_drops - disabled_before,
                     drop_count_after - drop_count));

  create_mcast_queues();
  for (int port = 0; port < NUM_PORTS; port++) queue_of[port] = MCAST_QUEUE_BASE % NUM_QUEUES + 8 * port;

  phase = "refused mappings";
  for (int trial = 0; trial < 32; trial++) begin
    int port = random_range(RNG_TEST, 0, NUM_PORTS - 1);
    int other = (port + random_range(RNG_TEST, 1, NUM_PORTS - 1)) % NUM_PORTS;
    int prio = random_range(RNG_TEST, 0, NUM_CLASSES - 1);
    int taken = MCAST_QUEUE_BASE % NUM_QUEUES + 8 * other + prio;
    apb_transfer(1'b1, REG_MCAST_QUEUE + 32 * port + 4 * prio, MCAST_QUEUE_EN | taken, 4'hF, rdata, slverr);
    if (!slverr) tb_error($sformatf("MCAST_QUEUE[%0d][%0d] took queue %0d of port %0d", port, prio, taken, other));
    reg_expect(REG_MCAST_QUEUE + 32 * port + 4 * prio, MCAST_QUEUE_EN | (MCAST_QUEUE_BASE % NUM_QUEUES + 8 * port + prio),
               "a refused MCAST_QUEUE");
  end

  // The same queue at another priority, a port's own queue again, and a swap
  // through a free queue are all accepted
  phase = "accepted mappings";
  apb_transfer(1'b1, REG_MCAST_QUEUE + 32 * 1 + 4 * 2, MCAST_QUEUE_EN | queue_of[0], 4'hF, rdata, slverr);
  if (slverr) tb_error("the queue of port 0 at priority 0 was refused to port 1 at priority 2");
  apb_transfer(1'b1, REG_MCAST_QUEUE + 32 * 1 + 4 * 2, MCAST_QUEUE_EN | (queue_of[1] + 2), 4'hF, rdata, slverr);
  if (slverr) tb_error("port 1 could not take its own queue back");
  apb_transfer(1'b1, REG_MCAST_QUEUE + 32 * 3, MCAST_QUEUE_EN | queue_of[3], 4'hF, rdata, slverr);
  if (slverr) tb_error("a write of the queue an entry already holds was refused");
  set_mcast_queue(4, 0, 100);
  set_mcast_queue(5, 0, queue_of[4]);
  set_mcast_queue(4, 0, queue_of[5]);
  reg_expect(REG_MCAST_QUEUE + 32 * 4, MCAST_QUEUE_EN | queue_of[5], "MCAST_QUEUE[4][0] after the swap");
  reg_expect(REG_MCAST_QUEUE + 32 * 5, MCAST_QUEUE_EN | queue_of[4], "MCAST_QUEUE[5][0] after the swap");
  queue_of[4] = MCAST_QUEUE_BASE % NUM_QUEUES + 8 * 5;
  queue_of[5] = MCAST_QUEUE_BASE % NUM_QUEUES + 8 * 4;

  // A disabled entry is written whatever it names and holds no queue. Port 7
  // gives its queue to port 8, and the queue of port 8 stays unused.
  phase = "disabled entries";
  shared_queue = queue_of[7];
  apb_transfer(1'b1, REG_MCAST_QUEUE + 32 * 7, queue_of[9], 4'hF, rdata, slverr);
  if (slverr) tb_error("a disabled MCAST_QUEUE[7][0] naming the queue of port 9 was refused");
  reg_expect(REG_MCAST_QUEUE + 32 * 7, queue_of[9], "MCAST_QUEUE[7][0] disabled");
  apb_transfer(1'b1, REG_MCAST_QUEUE + 32 * 8, MCAST_QUEUE_EN | shared_queue, 4'hF, rdata, slverr);
  if (slverr) tb_error("port 8 could not enable the queue that port 7 disabled");
  apb_transfer(1'b1, REG_MCAST_QUEUE + 32 * 7, MCAST_QUEUE_EN | shared_queue, 4'hF, rdata, slverr);
  if (!slverr) tb_error("port 7 enabled the queue that port 8 holds");
  reg_expect(REG_MCAST_QUEUE + 32 * 7, queue_of[9], "MCAST_QUEUE[7][0] after a refused write");
  reg_expect(REG_MCAST_QUEUE + 32 * 8, MCAST_QUEUE_EN | shared_queue, "MCAST_QUEUE[8][0]");
  queue_of[8] = shared_queue;
  queue_of[7] = MCAST_QUEUE_BASE % NUM_QUEUES + 8 * 8;

  // One copy per enabled port of every packet to all 16 ports, each in its
  // own queue. Port 7 gets none, and its old queue now serves port 8.
  phase = "copies after the refusals";
  for (int port = 0; port < NUM_PORTS; port++) releases[port] = mcast_copies_done[queue_of[port]];
  disabled_before = mcast_disabled_drops;
  for (int index = 0; index < 20; index++) offer(make_mcast_packet(1, index % NUM_PORTS, 0, 64));
  mcast_drain_report();
  for (int port = 0; port < NUM_PORTS; port++)
    if (mcast_copies_done[queue_of[port]] - releases[port] != (port == 7 ? 0 : 20))
      tb_error($sformatf("queue %0d of port %0d released %0d copies of %0d", queue_of[port], port,
                         mcast_copies_done[queue_of[port]] - releases[port], port == 7 ? 0 : 20));
  if (mcast_disabled_drops - disabled_before != 20)
    tb_error($sformatf("%0d copies for the disabled entry of port 7 dropped as disabled, expected 20",
                       mcast_disabled_drops - disabled_before));
  measured($sformatf("32 writes of a queue held by another port refused, 3 writes and a swap accepted, a disabled entry's queue enabled by another port and refused back, %0d copies of 20 packets to 15 ports in 15 queues",
                     gm_mcast_copies(0)));
endtask

// Cells and descriptors run out while copies are admitted, with every port
// stalled. Jumbo multicast fills a small pool, so that the copies ahead of the
// first admitted one drop for cells, and 64-byte multicast to all 16 ports
// uses up the descriptors down to the lossless reserve. Lossless traffic
// within its reserve must then never drop. The pool is small because the
// dynamic threshold of a queue that holds most of a large pool bites before
// the pool runs out.
task automatic test_mcast_exhaust();

  require_mcast();
  reg_write(reg_prio(LOSSLESS_PRIO, PRIO_MAP), 2 | 'h100);
  reg_write(reg_prio(4, PRIO_MAP), 1);
  reg_write(reg_prio(5, PRIO_MAP), 1);
  reg_write(reg_pool_size(0), NUM_CELLS / 16);
  reg_write(reg_pool_size(1), NUM_CELLS / 8);
  reg_write(reg_pool_size(2), NUM_CELLS / 16);
  reg_write(reg_prio(LOSSLESS_PRIO, PRIO_XOFF), NUM_CELLS / 64);
  reg_write(reg_prio(LOSSLESS_PRIO, PRIO_XON), NUM_CELLS / 128);
  reg_write(reg_prio(LOSSLESS_PRIO, PRIO_HEADROOM), NUM_CELLS / 128);
  reg_write(reg_profile_alpha(3), 6);
  set_ready_all(READY_NEVER);
  enable_ports('1);
  create_spread_queues(16);
  create_mcast_queues(3);
  create_groups(8);
  set_group(3, 'h0003);
  group_members[3] = 'h0003;

  // Cells of pool 0 first, then descriptors with 64-byte packets in pool 1
  phase = "lossy multicast";
  for (int index = 0; index < NUM_CELLS / 40; index++)
    offer(make_mcast_packet(random_chance(RNG_TEST, 500) ? 1 : random_group(), random_range(RNG_TEST, 0, 3),
                            random_range(RNG_TEST, 0, 3), random_range(RNG_TEST, 1000, MTU_BYTES)));
  for (int index = 0; index < NUM_CELLS / 16; index++)
    offer(make_mcast_packet(1, random_range(RNG_TEST, 0, 3), random_range(RNG_TEST, 4, 5), 64));
  wait_ingress_idle();
  wait_cycles(100);
  measured($sformatf("lossy phase: %0d copies admitted, %0d dropped (buffer %0d, pool %0d, queue %0d, descriptors %0d)",
                     gm_mcast_copies(0), gm_mcast_copies(1), gm_dropped(ADM_DROP_BUFFER), gm_dropped(ADM_DROP_POOL),
                     gm_dropped(ADM_DROP_QUEUE), gm_dropped(ADM_DROP_DESC)));
  if (gm_dropped(ADM_DROP_DESC) == 0 || gm_dropped(ADM_DROP_POOL) + gm_dropped(ADM_DROP_BUFFER) == 0)
    tb_error("lossy multicast ran out of neither descriptors nor cells");

  // Lossless unicast and multicast within the pool and the headroom
  phase = "lossless traffic";
  for (int index = 0; index < NUM_CELLS / 64; index++) begin
    offer(make_packet(index % 16, 0, LOSSLESS_PRIO, 64, FAULT_NONE));
    offer(make_mcast_packet(3, 1, LOSSLESS_PRIO, 64));
  end
  wait_ingress_idle();
  wait_cycles(100);
  measured($sformatf("lossless phase: %0d lossless copies dropped (target 0)", lossless_drops));
  if (lossless_drops != 0) tb_error($sformatf("%0d lossless copies dropped", lossless_drops));
  mcast_drain_report();
endtask

// Lossless 64-byte multicast to all 16 ports while every port is stalled:
// each packet holds one cell and 16 descriptors, so XOFF must rise on the
// descriptors long before the cells reach the XOFF point
task automatic test_mcast_xoff();
  localparam int IPORT = 2;
  localparam int XOFF_POINT = 64;
  int rise_packet = -1;

  require_mcast();
  if (!PFC_EN) fail("flow control is not in this build");
  reg_write(reg_prio(LOSSLESS_PRIO, PRIO_MAP), 2 | 'h100);
  reg_write(reg_pool_size(0), NUM_CELLS / 2);
  reg_write(reg_pool_size(2), NUM_CELLS / 8);
  reg_write(reg_prio(LOSSLESS_PRIO, PRIO_XOFF), XOFF_POINT);
  reg_write(reg_prio(LOSSLESS_PRIO, PRIO_XON), XOFF_POINT / 2);
  reg_write(reg_prio(LOSSLESS_PRIO, PRIO_HEADROOM), 256);
  set_ready_all(READY_NEVER);
  enable_ports('1);
  create_mcast_queues();
  create_groups(2);

  for (int count = 1; count <= 16; count++) begin
    offer(make_mcast_packet(1, IPORT, LOSSLESS_PRIO, 64));
    wait_ingress_idle();
    wait_cycles(40);
    if (pfc_xoff[IPORT][LOSSLESS_PRIO] === 1'b1 && rise_packet < 0) rise_packet = count;
    if (count * NUM_PORTS < XOFF_POINT && pfc_xoff[IPORT][LOSSLESS_PRIO] !== 1'b0)
      tb_error($sformatf("XOFF high with %0d descriptors held", count * NUM_PORTS));
    if (count * NUM_PORTS >= XOFF_POINT && pfc_xoff[IPORT][LOSSLESS_PRIO] !== 1'b1)
      tb_error($sformatf("XOFF low with %0d descriptors and %0d cells held", count * NUM_PORTS, count));
  end
  measured($sformatf("XOFF rose after packet %0d, at %0d descriptors and %0d cells (XOFF point %0d, expected at packet %0d), %0d lossless drops",
                     rise_packet, rise_packet * NUM_PORTS, rise_packet, XOFF_POINT, XOFF_POINT / NUM_PORTS, lossless_drops));
  if (lossless_drops != 0) tb_error($sformatf("%0d lossless copies dropped", lossless_drops));

  mcast_drain_report();
  wait_cycles(100);
  if (pfc_xoff[IPORT][LOSSLESS_PRIO] !== 1'b0) tb_error("XOFF still high after the drain");
endtask

// Lossy 64-byte multicast to all 16 stalled ports takes the descriptors down
// to the lossless reserve. One-cell lossless packets then fill their pool and
// the headroom of every ingress port, which uses the reserve to the last
// descriptor, and none of them may drop. A lossy packet after that finds no
// descriptor at all.
task automatic test_mcast_reserve();
  localparam int POOL = 256;
  localparam int HEADROOM = 32;
  localparam int XOFF_POINT = POOL / 4;
  int reserve = POOL + NUM_PORTS * HEADROOM;
  int lossy_admitted;
  int desc_drops;

  require_mcast();
  reg_write(reg_prio(LOSSLESS_PRIO, PRIO_MAP), 2 | 'h100);
  reg_write(reg_pool_size(2), POOL);
  reg_write(reg_prio(LOSSLESS_PRIO, PRIO_XOFF), XOFF_POINT);
  reg_write(reg_prio(LOSSLESS_PRIO, PRIO_XON), XOFF_POINT / 2);
  reg_write(reg_prio(LOSSLESS_PRIO, PRIO_HEADROOM), HEADROOM);
  set_ready_all(READY_NEVER);
  enable_ports('1);
  create_spread_queues(NUM_PORTS);
  create_mcast_queues();
  create_groups(2);

  phase = "lossy multicast down to the reserve";
  while (gm_dropped(ADM_DROP_DESC) < 2 * NUM_PORTS)
    offer(make_mcast_packet(1, random_range(RNG_TEST, 0, NUM_PORTS - 1), 0, 64));
  wait_ingress_idle();
  wait_cycles(100);
  lossy_admitted = gm_mcast_copies(0);
  desc_drops = gm_dropped(ADM_DROP_DESC);
  if (lossy_admitted != NUM_CELLS - reserve)
    tb_error($sformatf("lossy copies took %0d descriptors, the reserve leaves %0d", lossy_admitted, NUM_CELLS - reserve));

  // Four ports fill the pool up to their XOFF points, then every port fills
  // its headroom
  phase = "lossless traffic into the reserve";
  for (int iport = 0; iport < 4; iport++)
    for (int index = 0; index < XOFF_POINT; index++) offer(make_packet(iport, iport, LOSSLESS_PRIO, 64, FAULT_NONE));
  for (int iport = 0; iport < NUM_PORTS; iport++)
    for (int index = 0; index < HEADROOM; index++) offer(make_packet(iport, iport, LOSSLESS_PRIO, 100, FAULT_NONE));
  wait_ingress_idle();
  wait_cycles(100);
  if (lossless_drops != 0) tb_error($sformatf("%0d lossless packets dropped", lossless_drops));
  if (lossless_admits != reserve || lossless_headroom_admits != NUM_PORTS * HEADROOM)
    tb_error($sformatf("%0d lossless packets admitted, %0d into headroom, expected %0d and %0d", lossless_admits,
                       lossless_headroom_admits, reserve, NUM_PORTS * HEADROOM));

  phase = "lossy multicast with every descriptor held";
  offer(make_mcast_packet(1, 5, 0, 64));
  wait_ingress_idle();
  wait_cycles(100);
  if (gm_dropped(ADM_DROP_DESC) != desc_drops + NUM_PORTS)
    tb_error($sformatf("a lossy packet to 16 ports had %0d copies dropped for descriptors with none left",
                       gm_dropped(ADM_DROP_DESC) - desc_drops));
  measured($sformatf("lossy copies held %0d descriptors, the reserve %0d; %0d lossless packets admitted, %0d of them into headroom, %0d lossless drops (target 0)",
                     lossy_admitted, reserve, lossless_admits, lossless_headroom_admits, lossless_drops));
  mcast_drain_report();
endtask
