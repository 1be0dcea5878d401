// Release pairing tests
//
// The packets and copies of these tests are alike in everything a release
// names (queue, ingress port, priority, cells and headroom bit), and the port
// of their queue is stalled while a flush or delete runs, so that up to eight
// of them wait at the egress when the rest are discarded. The discard
// releases then come before packets ahead of the command leave, and the model
// first takes each one for a packet that is still to leave.

localparam int PAIR_PORT = 3;
localparam int PAIR_MEMBER = 6;
localparam int PAIR_OTHER = 7;
localparam int PAIR_UNSET = 8;
localparam int PAIR_IPORT = 2;
localparam int PAIR_QUEUE = 40;
localparam int PAIR_FILLER_QUEUE = 41;

// Groups with the stalled port and one other member, the stalled port with
// a member whose entry is disabled, the stalled port alone, and two ready
// ports
localparam int PAIR_GROUP_MEMBER = 11;
localparam int PAIR_GROUP_OTHER = 12;
localparam int PAIR_GROUP_UNSET = 13;
localparam int PAIR_GROUP_ALONE = 14;
localparam int PAIR_GROUP_READY = 15;

function automatic int pair_mcast_queue(int port);
  return MCAST_QUEUE_BASE % NUM_QUEUES + 8 * port;
endfunction

// Mostly one cell, some two, so that two classes of alike packets mix
function automatic int pair_length();
  return random_chance(RNG_TEST, 200) ? random_range(RNG_TEST, 129, 256) : random_range(RNG_TEST, 64, 128);
endfunction

task automatic pair_fillers(int count);
  for (int index = 0; index < count; index++) offer(make_packet(PAIR_FILLER_QUEUE, 0, 1, 64, FAULT_NONE));
endtask

task automatic pair_unicast_burst(int count, bit malformed, bit fixed = 1'b0);
  for (int index = 0; index < count; index++)
    offer(make_packet(PAIR_QUEUE, PAIR_IPORT, 0, fixed ? 64 : pair_length(),
                      malformed && index == count / 2 ? FAULT_KEEP : FAULT_NONE));
endtask

function automatic int pair_random_group();
  case (random_range(RNG_TEST, 0, 9))
    0, 1, 2: return PAIR_GROUP_MEMBER;
    3, 4: return PAIR_GROUP_OTHER;
    5: return PAIR_GROUP_UNSET;
    6, 7: return PAIR_GROUP_ALONE;
    default: return PAIR_GROUP_READY;
  endcase
endfunction

task automatic pair_mcast_burst(int count, bit fixed);
  for (int index = 0; index < count; index++)
    offer(make_mcast_packet(fixed ? PAIR_GROUP_MEMBER : pair_random_group(), PAIR_IPORT, 0,
                            fixed ? 64 : pair_length()));
endtask

task automatic pair_wait_outstanding();
  int waited = 0;
  wait_ingress_idle();
  while (gm_outstanding() != 0) begin
    @(posedge clk);
    if (++waited > 50000) fail($sformatf("%0d packets still outstanding", gm_outstanding()));
  end
endtask

// Unicast packets of one queue, flushed or deleted with the port stalled.
// Round 0 is always the same: 14 packets of 64 bytes with no fillers, so eight
// wait at the egress and six are flushed, and the port stays stalled for 400
// cycles. Later rounds draw fillers of another class on the port, a
// malformed packet among the alike ones, a second flush, a delete instead of
// the flush, and a ready port from 0 to 60 cycles after the push, so that
// the discards and the departures interleave.
task automatic test_pair_flush();
  int rounds = 24;
  int deletes = 0;
  int seconds = 0;

  void'($value$plusargs("rounds=%d", rounds));
  require_cmds();
  enable_ports('1);
  create_queue(PAIR_QUEUE, PAIR_PORT, 0);
  create_queue(PAIR_FILLER_QUEUE, PAIR_PORT, 1);
  cmd_collect(0);

  for (int round = 0; round < rounds; round++) begin
    int fillers = round == 0 ? 0 : random_range(RNG_TEST, 0, 4);
    int ahead = round == 0 ? 14 : random_range(RNG_TEST, 9, 18);
    int delay = round == 0 ? 400 : random_range(RNG_TEST, 0, 60);
    bit malformed = round != 0 && random_chance(RNG_TEST, 300);
    bit second = round != 0 && random_chance(RNG_TEST, 400);
    bit deleting = round % 5 == 4;

    phase = $sformatf("unicast round %0d, %0d fillers and %0d alike packets, ready %0d cycles after the %s",
                      round, fillers, ahead, delay, deleting ? "delete" : "flush");
    set_ready(PAIR_PORT, READY_NEVER);
    wait_cycles(4);
    pair_fillers(fillers);
    pair_unicast_burst(ahead, malformed, round == 0);
    wait_ingress_idle();
    wait_cycles(100);

    if (deleting) begin
      delete_queue(PAIR_QUEUE);
      create_queue(PAIR_QUEUE, PAIR_PORT, 0);
      deletes++;
    end else begin
      flush_queue(PAIR_QUEUE);
      if (second) begin
        pair_unicast_burst(random_range(RNG_TEST, 1, 4), 1'b0);
        wait_ingress_idle();
        flush_queue(PAIR_QUEUE);
        seconds++;
      end
    end
    wait_cycles(delay);
    set_ready(PAIR_PORT, READY_ALWAYS);
    cmd_collect(0);

    // Packets behind the commands
    pair_unicast_burst(random_range(RNG_TEST, 1, 5), 1'b0);
    pair_wait_outstanding();
  end

  measured($sformatf("%0d rounds (%0d deletes, %0d second flushes): %0d packets discarded, %0d discard releases first taken for a packet that then left",
                     rounds, deletes, seconds, gm_flushed(), gm_discards_handed(0)));
  if (gm_flushed() == 0) tb_error("no packet was discarded");
  if (gm_discards_handed(0) == 0) tb_error("no discard release came before an alike packet ahead of the command left");
endtask

// Multicast copies in the multicast queue of the stalled port, alike in
// every count, from groups that also send to a ready port, to a port whose
// entry is disabled (those copies are dropped), to the stalled port alone,
// and to two ready ports only. A packet's last copy is then either its
// copy on the stalled port, left or flushed, or a copy on a ready port that
// leaves after a younger packet's copies. Round 0 is always the same: 14
// packets of 64 bytes to the stalled port and a ready one, eight of them waiting
// at the egress and six flushed, with the port stalled for 400 cycles. Later
// rounds draw the groups, lengths, fillers, a second flush and a ready port
// from 0 to 60 cycles after the push. With +member_flushes some rounds also
// stall the other member's port and flush its queue.
task automatic test_pair_mcast();
  int rounds = 24;
  int member_flushes = 0;
  int seconds = 0;
  int ports[4] = '{PAIR_PORT, PAIR_MEMBER, PAIR_OTHER, PAIR_UNSET};
  bit member_rounds = $test$plusargs("member_flushes");

  void'($value$plusargs("rounds=%d", rounds));
  require_cmds();
  require_mcast();
  enable_ports('1);
  foreach (ports[index]) begin
    create_queue(pair_mcast_queue(ports[index]), ports[index], 0);
    if (ports[index] != PAIR_UNSET) set_mcast_queue(ports[index], 0, pair_mcast_queue(ports[index]));
  end
  create_queue(PAIR_FILLER_QUEUE, PAIR_PORT, 1);
  cmd_collect(0);
  set_group(PAIR_GROUP_MEMBER, 1 << PAIR_PORT | 1 << PAIR_MEMBER);
  set_group(PAIR_GROUP_OTHER, 1 << PAIR_PORT | 1 << PAIR_OTHER);
  set_group(PAIR_GROUP_UNSET, 1 << PAIR_PORT | 1 << PAIR_UNSET);
  set_group(PAIR_GROUP_ALONE, 1 << PAIR_PORT);
  set_group(PAIR_GROUP_READY, 1 << PAIR_MEMBER | 1 << PAIR_OTHER);

  for (int round = 0; round < rounds; round++) begin
    int fillers = round == 0 ? 0 : random_range(RNG_TEST, 0, 4);
    int ahead = round == 0 ? 14 : random_range(RNG_TEST, 9, 18);
    int delay = round == 0 ? 400 : random_range(RNG_TEST, 0, 60);
    bit member_stalled = round != 0 && random_chance(RNG_TEST, 400) && member_rounds;
    bit second = round != 0 && random_chance(RNG_TEST, 400);

    phase = $sformatf("multicast round %0d, %0d fillers and %0d alike packets, ready %0d cycles after the flush%s",
                      round, fillers, ahead, delay, member_stalled ? ", both members stalled" : "");
    set_ready(PAIR_PORT, READY_NEVER);
    if (member_stalled) set_ready(PAIR_MEMBER, READY_NEVER);
    wait_cycles(4);
    pair_fillers(fillers);
    pair_mcast_burst(ahead, round == 0);
    wait_ingress_idle();
    wait_cycles(100);

    flush_queue(pair_mcast_queue(PAIR_PORT));
    if (second) begin
      pair_mcast_burst(random_range(RNG_TEST, 1, 4), 1'b0);
      wait_ingress_idle();
      flush_queue(pair_mcast_queue(PAIR_PORT));
      seconds++;
    end
    if (member_stalled) begin
      flush_queue(pair_mcast_queue(PAIR_MEMBER));
      member_flushes++;
    end
    wait_cycles(delay);
    set_ready(PAIR_PORT, READY_ALWAYS);
    if (member_stalled) begin
      wait_cycles(random_range(RNG_TEST, 0, 60));
      set_ready(PAIR_MEMBER, READY_ALWAYS);
    end
    cmd_collect(0);

    pair_mcast_burst(random_range(RNG_TEST, 1, 5), 1'b0);
    pair_wait_outstanding();
  end

  measured($sformatf("%0d rounds (%0d second flushes, %0d flushes of the other member): %0d copies admitted, %0d dropped, %0d left, %0d flushed, %0d discard releases first taken for a copy that then left",
                     rounds, seconds, member_flushes, gm_mcast_copies(0), gm_mcast_copies(1), gm_mcast_copies(2),
                     gm_mcast_copies(3), gm_discards_handed(1)));
  if (gm_mcast_copies(1) == 0) tb_error("no copy was dropped");
  if (gm_discards_handed(1) == 0) tb_error("no discard release came before an alike copy ahead of the flush left");
endtask
