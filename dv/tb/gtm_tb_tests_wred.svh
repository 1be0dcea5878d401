// WRED, ECN marking and counter tests

task automatic require_wred();
  if (!wred_built) fail("WRED is not built in this design");
endtask

task automatic require_stats();
  if (!stats_built) fail("the counters are not built in this design");
endtask

// One ramp per profile: off, a 10 % ramp, a full ramp with MARK_MAX, MAX
// only, a steep ramp, and three random ones
task automatic set_wred_profiles();
  set_wred(0, 0, 0, 0, 1'b0, 1'b0);
  set_wred(1, 10, 200, 552, 1'b1, 1'b0);
  set_wred(2, 0, 50, 20972, 1'b1, 1'b1);
  set_wred(3, 100, 100, 0, 1'b1, 1'b0);
  set_wred(4, 5, 400, 65535, 1'b1, 1'b1);
  for (int profile = 5; profile < NUM_PROFILES; profile++) begin
    int min = random_range(RNG_TEST, 0, 300);
    set_wred(profile, min, min + random_range(RNG_TEST, 1, 600), random_range(RNG_TEST, 0, 65535),
             1'b1, random_chance(RNG_TEST, 500));
  end
endtask

function automatic packet_t make_wred_packet(int qid, int iport, int prio, int length);
  bit ecn = random_chance(RNG_TEST, 500);
  bit ipv6 = random_chance(RNG_TEST, 400);
  int offset = random_range(RNG_TEST, HEADER_BYTES, 127);
  return make_ip_packet(qid, iport, prio, length, ecn, ipv6, offset);
endfunction

function automatic int wred_length();
  case (random_range(RNG_TEST, 0, 3))
    0: return random_range(RNG_TEST, 64, 160);
    1: return random_range(RNG_TEST, 161, 600);
    2: return random_range(RNG_TEST, 601, 3000);
    default: return random_range(RNG_TEST, 3001, MTU_BYTES);
  endcase
endfunction

// Ramps of every profile on slow ports, a seed written while idle, IPv4 and
// IPv6 headers at every offset, and priority 7 lossless
task automatic test_wred();
  int queues[$];
  int seed_value;
  int data;

  require_wred();
  reg_write(reg_prio(7, PRIO_MAP), 'h100);
  set_wred_profiles();
  seed_value = int'(next_random(RNG_TEST)) | 1;
  reg_write(REG_WRED_LFSR, seed_value);
  reg_expect(REG_WRED_LFSR, seed_value, "WRED_LFSR after the seed write");
  for (int port = 0; port < NUM_PORTS; port++) set_ready(port, READY_DUTY, random_range(RNG_TEST, 20, 150));
  enable_ports('1);
  for (int index = 0; index < 32; index++) begin
    create_queue(100 + index, index % NUM_PORTS, index % NUM_CLASSES, MTU_BYTES, index % NUM_PROFILES);
    active_queues.push_back(100 + index);
    queues.push_back(100 + index);
  end
  cmd_collect(0);
  if (mcast_built) begin
    create_mcast_queues(4);
    create_groups(12);
  end

  for (int index = 0; index < packet_count; index++) begin
    int iport = random_range(RNG_TEST, 0, NUM_PORTS - 1);
    int prio = random_range(RNG_TEST, 0, NUM_CLASSES - 1);
    packet_t packet;
    if (mcast_built && random_chance(RNG_TEST, 150)) begin
      packet = make_wred_packet(random_group(), iport, prio, wred_length());
      packet.fault = FAULT_MCAST;
    end else begin
      packet = make_wred_packet(random_queue(), iport, prio, wred_length());
    end
    offer(packet);
  end
  wait_ingress_idle();
  ready_all = 1'b1;
  while (gm_outstanding() != 0) @(posedge clk);
  wait_cycles(100);

  reg_read(REG_WRED_LFSR, data);
  if (data != gm_wred_lfsr())
    tb_error($sformatf("WRED_LFSR reads 0x%08h at idle, the model's register is 0x%08h", data, gm_wred_lfsr()));
  measured($sformatf("%0d decisions: %0d marked, %0d WRED drops, %0d above the maximum, %0d marks seen at the egress in %0d checked headers, register %s the model",
                     adm_events, gm_marks(), gm_dropped(ADM_DROP_WRED), gm_dropped(ADM_DROP_WRED_MAX),
                     ecn_marks_seen, ecn_checks, data == gm_wred_lfsr() ? "equal to" : "differs from"));
  if (gm_dropped(ADM_DROP_WRED) == 0 || gm_dropped(ADM_DROP_WRED_MAX) == 0 || ecn_marks_seen == 0)
    tb_error("the ramps gave no WRED drop, no drop above the maximum or no mark");
  if (stats_built) stats_check_idle(queues);
endtask

// Counters after random traffic with drops, marks, flushes and multicast,
// read with and without clear while traffic runs
task automatic test_stats();
  int queues[$];
  int unicast[$];
  int data;
  bit slverr;
  bit stop_reads;
  int flushes = 0;

  require_stats();
  apb_transfer(1'b1, REG_STATS_SELECT, NUM_QUEUES, 4'hF, data, slverr);
  if (!slverr) tb_error("STATS_SELECT took a queue number of NUM_QUEUES");
  apb_transfer(1'b1, REG_STATS_LOW, 0, 4'hF, data, slverr);
  if (!slverr) tb_error("a write to STATS_LOW completed without o_pslverr");
  apb_transfer(1'b0, REG_STATS_SELECT + 'h10, 0, 4'h0, data, slverr);
  if (!slverr) tb_error("a read of 0x0C10 completed without o_pslverr");

  set_ready_random();
  ingress_gap_per_mille = 100;
  ingress_gap_max = 4;
  reg_write(reg_pool_size(0), NUM_CELLS / 2);
  for (int profile = 0; profile < NUM_PROFILES; profile++) reg_write(reg_profile_alpha(profile), random_range(RNG_TEST, 3, 8));
  if (wred_built) set_wred_profiles();
  enable_ports('1);
  for (int index = 0; index < 24; index++) begin
    create_queue(300 + index, index % NUM_PORTS, index % NUM_CLASSES, MTU_BYTES, index % NUM_PROFILES);
    active_queues.push_back(300 + index);
    queues.push_back(300 + index);
    unicast.push_back(300 + index);
  end
  cmd_collect(0);
  if (mcast_built) begin
    create_mcast_queues(1);
    create_groups(8);
    for (int port = 0; port < NUM_PORTS; port++) queues.push_back(MCAST_QUEUE_BASE % NUM_QUEUES + 8 * port);
  end

  fork
    begin
      for (int index = 0; index < packet_count; index++) begin
        int iport = random_range(RNG_TEST, 0, NUM_PORTS - 1);
        packet_t packet;
        if (mcast_built && random_chance(RNG_TEST, 200)) begin
          packet = make_wred_packet(random_group(), iport, 0, wred_length());
          packet.fault = FAULT_MCAST;
        end else begin
          packet = make_wred_packet(random_queue(), iport, 0, wred_length());
        end
        offer(packet);
      end
      wait_ingress_idle();
      stop_reads = 1'b1;
    end
    begin
      int reads = 0;
      while (!stop_reads) begin
        int qid = queues[random_range(RNG_TEST, 0, queues.size() - 1)];
        int counter = random_range(RNG_TEST, 0, 3);
        bit clear = random_chance(RNG_TEST, 700);
        longint value;
        stats_read(qid, counter, clear, value);
        if (random_chance(RNG_TEST, 300)) stats_read(qid, counter, 1'b1, value);
        if (cmds_built && random_chance(RNG_TEST, 50)) begin
          flush_queue(unicast[random_range(RNG_TEST, 0, unicast.size() - 1)]);
          flushes++;
        end
        reads++;
        wait_cycles(random_range(RNG_TEST, 0, 40));
      end
      cmd_collect(0);
      measured($sformatf("%0d counter reads and %0d flushes under traffic, %0d packets discarded", reads, flushes,
                         gm_flushed()));
    end
  join

  ready_all = 1'b1;
  while (gm_outstanding() != 0) @(posedge clk);
  wait_cycles(100);
  stats_check_idle(queues);
  measured($sformatf("%0d queues, four counters each, add up to the model's events after clear-on-read under traffic",
                     queues.size()));
endtask
