// Classifier model on the ingress stream

packet_t send_queue[$];
bit stop_traffic;
int next_seq = 1;

// Driver state
packet_t ingress_packet;
bit ingress_busy;
int ingress_beat;
int ingress_gap;
real ingress_credit;

// Traffic shape, set by the tests
real ingress_bits_per_cycle = 0.0;
int ingress_gap_per_mille = 0;
int ingress_gap_max = 1;
int ingress_stall_per_mille = 0;

// Figures
longint ingress_packets;
longint ingress_beats;
longint ingress_bytes;
longint ingress_first_accept;

function automatic packet_t make_packet(int qid, int iport, int prio, int length, fault_e fault);
  packet_t packet;
  int beats;

  // A fault that needs two beats gets a packet that has them
  if (fault == FAULT_EARLY_LAST && length <= CELL_BYTES) length = random_range(RNG_TEST, 129, 1024);

  beats = cells_of_length(length);
  packet.seq = next_seq++;
  packet.qid = qid;
  packet.iport = iport;
  packet.prio = prio;
  packet.length = length;
  packet.ecn = random_chance(RNG_TEST, 500);
  packet.hdr_offset = random_range(RNG_TEST, 0, 127);
  packet.ipv6 = random_chance(RNG_TEST, 500);
  packet.fault = fault;
  packet.length_field = length;
  packet.beats = beats;
  packet.fault_beat = -1;
  packet.keep_count = 0;
  packet.copies = 1;

  case (fault)
    FAULT_LENGTH: begin
      packet.length_field = random_chance(RNG_TEST, 300) ? 0 : random_range(RNG_TEST, MTU_BYTES + 1, 16383);
      packet.beats = random_range(RNG_TEST, 1, 3);
    end
    FAULT_EARLY_LAST: packet.beats = random_range(RNG_TEST, 1, beats - 1);
    FAULT_NO_LAST: packet.beats = beats + random_range(RNG_TEST, 1, 3);
    FAULT_KEEP: begin
      int good;
      packet.fault_beat = random_range(RNG_TEST, 0, beats - 1);
      good = packet.fault_beat == beats - 1 ? last_beat_bytes(length) : KEEP_W;
      if (good == KEEP_W) packet.keep_count = random_range(RNG_TEST, 1, KEEP_W - 1);
      else if (good == 1 || random_chance(RNG_TEST, 500)) packet.keep_count = good + 1;
      else packet.keep_count = good - 1;
    end
    default: ;
  endcase
  return packet;
endfunction

function automatic logic [TUSER_W-1:0] packet_tuser(packet_t packet);
  sideband_t sideband;
  sideband.mcast = packet.fault == FAULT_MCAST;
  sideband.dest = qid_t'(packet.qid);
  sideband.iport = port_t'(packet.iport);
  sideband.prio = prio_t'(packet.prio);
  sideband.length = len_t'(packet.length_field);
  sideband.ecn_capable = packet.ecn;
  sideband.hdr_offset = 7'(packet.hdr_offset);
  sideband.ipv6 = packet.ipv6;
  return sideband;
endfunction

task automatic drive_beat(packet_t packet, int beat);
  int beats = cells_of_length(packet.length);
  keep_t keep = '1;

  if (packet.fault != FAULT_LENGTH && beat == beats - 1) keep = keep_of_count(last_beat_bytes(packet.length));
  if (beat == packet.fault_beat) keep = keep_of_count(packet.keep_count);

  s_tdata <= ingress_data(packet, beat);
  s_tkeep <= keep;
  s_tlast <= beat == packet.beats - 1;

  // The sideband counts on the first beat only, so later beats carry noise
  if (beat == 0) s_tuser <= packet_tuser(packet);
  else s_tuser <= {next_random(RNG_INGRESS), next_random(RNG_INGRESS)};
endtask

// Beat taken at this edge, reported to the model before any decision
task automatic monitor_ingress();
  if (!(rst_n && s_tvalid && s_tready)) return;
  if (!ingress_busy) begin
    tb_error("ingress beat taken while the classifier model offered none");
    return;
  end
  if (ingress_beat == 0) begin
    gm_pkt_sent(cycle, ingress_packet.seq, longint'(s_tuser),
                ingress_packet.fault != FAULT_NONE && ingress_packet.fault != FAULT_MCAST);
    ingress_packets++;
    cover_arrival(ingress_packet.qid);
    ingress_bytes += ingress_packet.length;
    if (ingress_first_accept < 0) ingress_first_accept = cycle;
  end
  ingress_beats++;
  ingress_beat++;
  if (ingress_beat == ingress_packet.beats) ingress_busy = 1'b0;
endtask

// Next beat, honouring tready as plain AXI4-Stream: a beat once offered stays
// until it is taken
task automatic drive_ingress(bit in_reset);
  bit valid = 1'b0;

  if (in_reset) begin
    s_tvalid <= 1'b0;
    ingress_busy = 1'b0;
    ingress_gap = 0;
    ingress_credit = 0.0;
    return;
  end

  if (ingress_bits_per_cycle > 0.0) begin
    ingress_credit += ingress_bits_per_cycle;
    if (ingress_credit > 8.0 * MTU_BYTES) ingress_credit = 8.0 * MTU_BYTES;
  end

  if (s_tvalid && !(rst_n && s_tready)) return;

  if (ingress_busy) begin
    if (!random_chance(RNG_INGRESS, ingress_stall_per_mille)) begin
      valid = 1'b1;
      drive_beat(ingress_packet, ingress_beat);
    end
  end else if (ingress_gap > 0) begin
    ingress_gap--;
  end else if (send_queue.size() != 0 && (ingress_bits_per_cycle == 0.0 || ingress_credit >= 0.0)) begin
    ingress_packet = send_queue.pop_front();
    ingress_busy = 1'b1;
    ingress_beat = 0;
    if (ingress_bits_per_cycle > 0.0) ingress_credit -= 8.0 * ingress_packet.length * ingress_packet.copies;
    if (random_chance(RNG_INGRESS, ingress_gap_per_mille))
      ingress_gap = random_range(RNG_INGRESS, 1, ingress_gap_max);
    valid = 1'b1;
    drive_beat(ingress_packet, 0);
  end
  s_tvalid <= valid;
endtask

// Offer one packet, waiting while the classifier model has enough in hand.
// Once the test stops its traffic the packet is not sent.
task automatic offer(packet_t packet);
  while (send_queue.size() >= 4) @(posedge clk);
  if (!stop_traffic) send_queue.push_back(packet);
endtask

task automatic wait_ingress_idle();
  while (send_queue.size() != 0 || ingress_busy) @(posedge clk);
endtask
