// Registers of multicast, WRED and the counters, IP headers and the ECN check

localparam int REG_MCAST_QUEUE = 'h0800;
localparam int REG_GROUP_INDEX = 'h0A00;
localparam int REG_GROUP_MEMBERS = 'h0A04;
localparam int REG_WRED = 'h0600;
localparam int REG_WRED_LFSR = 'h0680;
localparam int REG_STATS_SELECT = 'h0C00;
localparam int REG_STATS_LOW = 'h0C04;
localparam int REG_STATS_HIGH = 'h0C08;

localparam int OP_DELETE = 3;
localparam int OP_FLUSH = 4;
localparam int OP_MOVE = 5;

localparam int STATS_TX_PACKETS = 0;
localparam int STATS_TX_BYTES = 1;
localparam int STATS_DROPS = 2;
localparam int STATS_MARKS = 3;

bit wred_built;
bit mcast_built;
bit stats_built;
bit cmds_built;

// Plain transfer that the model does not see
task automatic apb_raw(bit write, int addr, int data, output int rdata);
  if (apb_end_cycle == cycle) @(posedge clk);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= write;
  paddr <= 16'(addr);
  pwdata <= data;
  pstrb <= write ? 4'hF : 4'h0;
  @(posedge clk);
  penable <= 1'b1;
  do @(posedge clk); while (pready !== 1'b1);
  psel <= 1'b0;
  penable <= 1'b0;
  apb_end_cycle = cycle;
  rdata = prdata;
endtask

// A flush of queue NUM_QUEUES completes with UNSUPPORTED where the commands
// are not built and with BAD_QUEUE where they are. Its argument, completion
// and interrupt bits are put back as they were.
task automatic probe_commands(output bit built);
  int data;
  int waited = 0;
  apb_raw(1'b1, REG_CMD_ARG0, NUM_QUEUES, data);
  apb_raw(1'b1, REG_CMD, OP_FLUSH | 'hFF << 8, data);
  do begin
    apb_raw(1'b0, REG_CMD_STATUS, 0, data);
    if (++waited > 10000) fail("the probe command never completed");
  end while (data[12:8] == 0);
  apb_raw(1'b0, REG_CMD_CPL, 0, data);
  built = data[3:0] == 3;
  if (data[3:0] != 3 && data[3:0] != 2) tb_error($sformatf("flush of queue NUM_QUEUES completed with status %0d", data[3:0]));
  apb_raw(1'b1, REG_CMD_ARG0, 0, data);
  apb_raw(1'b1, REG_IRQ_STATUS, IRQ_CMD_DONE | IRQ_CMD_ERROR, data);
endtask

// Units present in this build
//
// A unit that is not built reads its window as zero, so a value written to a
// register of the unit and read back tells whether it is there. We keep the
// test's random streams as they were, so the probe does not change its traffic.
task automatic probe_units();
  longint unsigned saved[3] = random_state;
  int data;

  reg_read(REG_WRED_LFSR, data);
  wred_built = data != 0;
  reg_write(REG_GROUP_INDEX, 'h155);
  reg_read(REG_GROUP_INDEX, data);
  mcast_built = data == 'h155;
  reg_write(REG_GROUP_INDEX, 0);
  reg_write(REG_STATS_SELECT, 3);
  reg_read(REG_STATS_SELECT, data);
  stats_built = data == 3;
  reg_write(REG_STATS_SELECT, 0);
  random_state = saved;
  probe_commands(cmds_built);

  if (wred_built && !WRED_EN) tb_error("WRED_LFSR reads non-zero in a build without WRED");
  if (mcast_built && !MCAST_EN) tb_error("GROUP_INDEX holds a value in a build without multicast");
  if (WRED_EN && !wred_built) $display("tb: WRED is not built, its window reads zero");
  if (MCAST_EN && !mcast_built) $display("tb: multicast is not built, its window reads zero");
  if (!stats_built) $display("tb: the counters are not built, their window reads zero");
  if (!cmds_built) $display("tb: flush, delete and move are not built");
  gm_features(int'(wred_built), int'(mcast_built), int'(stats_built));
  gm_cmds_build(int'(cmds_built));
endtask

// Register helpers
task automatic set_mcast_queue(int port, int prio, int qid);
  reg_write(REG_MCAST_QUEUE + 32 * port + 4 * prio, qid);
endtask

task automatic set_group(int group, int members);
  reg_write(REG_GROUP_INDEX, group);
  reg_write(REG_GROUP_MEMBERS, members);
endtask

task automatic set_wred(int profile, int min, int max, int slope, bit enable, bit mark_max);
  reg_write(REG_WRED + 16 * profile, min);
  reg_write(REG_WRED + 16 * profile + 4, max);
  reg_write(REG_WRED + 16 * profile + 8, slope);
  reg_write(REG_WRED + 16 * profile + 12, int'(enable) | int'(mark_max) << 1);
endtask

// One counter through the window, checked against the model's events
task automatic stats_read(int qid, int counter, bit clear, output longint value);
  longint start;
  int low;
  int high;

  reg_write(REG_STATS_SELECT, qid | counter << 16 | int'(clear) << 24);
  start = cycle;
  reg_read(REG_STATS_LOW, low);
  reg_read(REG_STATS_HIGH, high);
  value = {32'(high), 32'(low)};
  void'(gm_stats_read(cycle, start, qid, counter, int'(clear), low, high));
endtask

// Clears every counter of the queues and checks that the clearing reads of
// the test add up to the model's events
task automatic stats_check_idle(int queues[$]);
  longint value;
  foreach (queues[index])
    for (int counter = 0; counter < 4; counter++) begin
      stats_read(queues[index], counter, 1'b1, value);
      void'(gm_stats_final(cycle, queues[index], counter));
      stats_read(queues[index], counter, 1'b1, value);
      if (value != 0) tb_error($sformatf("counter %0d of queue %0d reads %0d right after its clear", counter,
                                         queues[index], value));
    end
endtask

// IP headers
//
// A packet of a WRED test carries an IPv4 or IPv6 header at its header offset,
// kept here by sequence number. The egress check accepts each beat either as
// sent or with the ECN mark, and tells the model which it saw.
typedef struct {
  int offset;
  bit ipv6;
  int length;
  int packet_length;
  logic [7:0] bytes[40];
} ip_header_t;

ip_header_t ip_headers[int];
int ecn_state[int];
longint ecn_marks_seen;
longint ecn_checks;

function automatic int ipv4_checksum(logic [7:0] bytes[40]);
  int unsigned sum = 0;
  for (int index = 0; index < 20; index += 2)
    if (index != 10) sum += {bytes[index], bytes[index+1]};
  while (sum >> 16 != 0) sum = (sum & 'hFFFF) + (sum >> 16);
  return int'(~sum & 'hFFFF);
endfunction

// Old ECN field: not ECT, ECT(1), ECT(0) or CE, by the sideband flag
function automatic int header_ecn(bit capable);
  if (!capable) return 0;
  case (random_range(RNG_TEST, 0, 9))
    0: return 3;
    1, 2, 3, 4: return 1;
    default: return 2;
  endcase
endfunction

function automatic packet_t make_ip_packet(int qid, int iport, int prio, int length, bit ecn, bit ipv6,
                                           int offset);
  packet_t packet = make_packet(qid, iport, prio, length, FAULT_NONE);
  ip_header_t header;
  int field = header_ecn(ecn);

  packet.ecn = ecn;
  packet.ipv6 = ipv6;
  packet.hdr_offset = offset;
  header.offset = offset;
  header.ipv6 = ipv6;
  header.length = ipv6 ? 40 : 20;
  header.packet_length = length;
  for (int index = 0; index < 40; index++) header.bytes[index] = 8'(next_random(RNG_TEST));
  if (ipv6) begin
    header.bytes[0] = 8'h60 | header.bytes[0][3:0];
    header.bytes[1][5:4] = 2'(field);
  end else begin
    int checksum;
    header.bytes[0] = 8'h45;
    header.bytes[1] = {header.bytes[1][7:2], 2'(field)};
    header.bytes[2] = 8'((length - offset) >> 8);
    header.bytes[3] = 8'(length - offset);
    header.bytes[8] = 8'd64;
    header.bytes[9] = 8'd17;
    checksum = ipv4_checksum(header.bytes);
    header.bytes[10] = 8'(checksum >> 8);
    header.bytes[11] = 8'(checksum);
  end
  ip_headers[packet.seq] = header;
  if (!ipv6) begin
    logic [7:0] marked[40];
    for (int index = 0; index < 40; index++) marked[index] = header_byte(header, offset + index, 1'b1);
    if (ipv4_checksum(marked) != {marked[10], marked[11]})
      tb_error($sformatf("marked header of seq %0d has a wrong checksum in the testbench", packet.seq));
  end
  return packet;
endfunction

// Byte as sent, or as the mark leaves it
function automatic logic [7:0] header_byte(ip_header_t header, int index, bit marked);
  int position = index - header.offset;
  logic [7:0] value = header.bytes[position];
  if (!marked) return value;
  if (header.ipv6) begin
    if (position == 1) value[5:4] = 2'b11;
  end else if (header.bytes[1][1:0] != 2'b11) begin
    int unsigned sum = {8'h00, ~{header.bytes[10], header.bytes[11]}} + 3 - header.bytes[1][1:0];
    sum = (sum & 'hFFFF) + (sum >> 16);
    if (position == 1) value[1:0] = 2'b11;
    if (position == 10) value = 8'(~sum >> 8);
    if (position == 11) value = 8'(~sum);
  end
  return value;
endfunction

function automatic data_t packet_beat(int seq, int qid, int length, int beat, bit marked);
  data_t data = payload_beat(seq, qid, length, beat);
  ip_header_t header;
  if (!ip_headers.exists(seq)) return data;
  header = ip_headers[seq];
  for (int position = 0; position < header.length; position++) begin
    int index = header.offset + position;
    if (index / KEEP_W == beat && index < length) data[8*(index%KEEP_W)+:8] = header_byte(header, index, marked);
  end
  return data;
endfunction

function automatic data_t ingress_data(packet_t packet, int beat);
  return packet_beat(packet.seq, packet.qid, packet.length, beat, 1'b0);
endfunction

// The mark is seen where the packet holds the bytes it changes and the field
// was not CE already. An IPv4 header at offset 117 is never marked, because
// its checksum would straddle two beats.
function automatic bit mark_visible(int seq);
  ip_header_t header;
  if (!ip_headers.exists(seq)) return 1'b0;
  header = ip_headers[seq];
  if (header.ipv6) return header.offset + 2 <= header.packet_length && header.bytes[1][5:4] != 2'b11;
  return header.offset + 12 <= header.packet_length && header.offset != 117 && header.bytes[1][1:0] != 2'b11;
endfunction

// One egress beat against the data as sent and as marked. A beat that only the
// marked data explains records the mark for the packet on this port.
function automatic bit egress_data_ok(int port, int seq, int qid, int length, int beat, data_t data, data_t mask);
  int key = seq * NUM_PORTS + port;
  bit plain = ((data ^ packet_beat(seq, qid, length, beat, 1'b0)) & mask) == '0;
  bit marked;
  if (beat == 0) ecn_state[key] = -1;
  if (!ip_headers.exists(seq) || !mark_visible(seq)) return plain;
  marked = ((data ^ packet_beat(seq, qid, length, beat, 1'b1)) & mask) == '0;
  if (plain && marked) return 1'b1;
  if (!plain && !marked) return 1'b0;
  if (ecn_state[key] >= 0 && ecn_state[key] != int'(marked)) begin
    rx_note(port, $sformatf("seq %0d has the ECN mark in part of its header only", seq));
    return 1'b0;
  end
  ecn_state[key] = int'(marked);
  return 1'b1;
endfunction

// At tlast: the mark seen, or its absence, goes to the model
task automatic egress_mark_check(int port, int seq);
  int key = seq * NUM_PORTS + port;
  if (!ip_headers.exists(seq) || !mark_visible(seq)) return;
  ecn_checks++;
  if (ecn_state[key] == 1) ecn_marks_seen++;
  if (gm_ecn_seen(cycle, port, seq, int'(ecn_state[key] == 1)) != 0)
    $display("tb: seq %0d has its IPv%0d header at offset %0d and length %0d", seq,
             ip_headers[seq].ipv6 ? 6 : 4, ip_headers[seq].offset, ip_headers[seq].packet_length);
  ecn_state.delete(key);
endtask

