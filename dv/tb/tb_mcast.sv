// Multicast testbench at the top level, with its own scoreboard of copies
module tb_mcast
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    parameter int NUM_CELLS = 16384
);

  localparam int MAX_ERRORS = 20;
  localparam int MCAST_QUEUE_BASE = NUM_QUEUES / 2;
  localparam int DEAD_QUEUE = NUM_QUEUES - 1;
  localparam int NUM_TEST_GROUPS = 64;
  localparam int STALL_CYCLES = 20000;
  // About five times the longest test, so that a stalled mutant ends soon
  localparam int WATCHDOG_CYCLES = 300_000;

  // Register addresses
  localparam int REG_STATUS = 'h0010;
  localparam int REG_CTRL = 'h0014;
  localparam int REG_LEN_ERROR_COUNT = 'h0040;
  localparam int REG_DROP_COUNT = 'h0048;
  localparam int REG_CMD_ARG0 = 'h0080;
  localparam int REG_CMD_ARG1 = 'h0084;
  localparam int REG_CMD = 'h0090;
  localparam int REG_CMD_CPL = 'h0098;
  localparam int REG_PORT_CFG = 'h0100;
  localparam int REG_PRIO_MAP = 'h0400;
  localparam int REG_PG_LIMIT = 'h0404;
  localparam int REG_XOFF = 'h0408;
  localparam int REG_HEADROOM = 'h0410;
  localparam int REG_POOL_SIZE = 'h0500;
  localparam int REG_MCAST_QUEUE = 'h0800;
  localparam int MCAST_QUEUE_EN = 'h8000;
  localparam int REG_GROUP_INDEX = 'h0A00;
  localparam int REG_GROUP_MEMBERS = 'h0A04;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic s_tvalid = 1'b0;
  logic s_tready;
  data_t s_tdata = '0;
  keep_t s_tkeep = '0;
  logic s_tlast = 1'b0;
  sideband_t s_tuser = '0;
  logic m_tvalid;
  port_t m_tdest;
  data_t m_tdata;
  keep_t m_tkeep;
  logic m_tlast;
  logic [NUM_PORTS-1:0] m_tready = '0;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pfc_xoff;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic occ_adm_valid;
  occ_adm_t occ_adm;
  logic occ_rel_valid;
  occ_rel_t occ_rel;

  gtm_top #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_CELLS (NUM_CELLS)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_s_tvalid(s_tvalid),
      .o_s_tready(s_tready),
      .i_s_tdata(s_tdata),
      .i_s_tkeep(s_tkeep),
      .i_s_tlast(s_tlast),
      .i_s_tuser(s_tuser),
      .o_m_tvalid(m_tvalid),
      .o_m_tdest(m_tdest),
      .o_m_tdata(m_tdata),
      .o_m_tkeep(m_tkeep),
      .o_m_tlast(m_tlast),
      .i_m_tready(m_tready),
      .i_pfc_rx_valid('0),
      .i_pfc_rx_enable('0),
      .i_pfc_rx_quanta('0),
      .o_pfc_xoff(pfc_xoff),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(pstrb),
      .i_pprot(3'b000),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_irq(irq),
      .o_occ_adm_valid(occ_adm_valid),
      .o_occ_adm(occ_adm),
      .o_occ_rel_valid(occ_rel_valid),
      .o_occ_rel(occ_rel)
  );

  // Packets sent, by sequence number
  typedef struct {
    bit    mcast;
    int    dest;
    int    iport;
    int    prio;
    int    length;
    bit    malformed;
    int    admitted;
    int    received;
    int    flushed;
    int    last_qid;
    bit    shared_released;
  } packet_t;

  // Admission request the scoreboard expects next
  typedef struct {
    int seq;
    int port;
    adm_req_t req;
  } expect_req_t;

  packet_t packets[int];
  expect_req_t expect_reqs[$];
  int queue_expect[int][$];
  int expect_at_port[NUM_PORTS][int];
  logic [NUM_PORTS-1:0] groups[NUM_GROUPS];
  int mcast_queue_of[NUM_PORTS][NUM_CLASSES];

  longint cycle;
  int errors;
  string test_name;
  int next_seq;

  // Counts for the end checks
  longint verdict_drops;
  longint empty_group_drops;
  longint malformed_sent;
  longint malformed_admitted;
  longint lossless_drops;
  longint copies_admitted;
  longint copies_received;
  longint mcast_packets_held;
  longint malformed_mcast_held;
  longint unicast_admitted;
  longint rel_queue_only;
  longint rel_shared_only;
  longint rel_both;
  longint adm_code_count[16];
  longint mid_replication_drops;
  int queue_adm_copies[int];
  int queue_rel_copies[int];
  longint copies_flushed;
  bit flush_queue[int];
  bit flush_traffic_stop;
  bit lossless_prio[NUM_CLASSES];

  // Ingress and egress control
  int ready_per_mille[NUM_PORTS];
  bit ready_hold;
  packet_t send_queue[$];
  int send_seq_queue[$];

  function automatic void error(string message);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic [7:0] payload_byte(int seq, int index);
    return 8'((seq * 37) ^ (index * 11) ^ (index >> 8));
  endfunction

  // Beat of a packet: sequence number and length up front, then a pattern
  function automatic data_t beat_data(int seq, int length, int beat);
    data_t data;
    for (int lane = 0; lane < KEEP_W; lane++) begin
      data[8*lane+:8] = payload_byte(seq, beat * KEEP_W + lane);
    end
    if (beat == 0) begin
      data[31:0]  = 32'(seq);
      data[47:32] = 16'(length);
    end
    return data;
  endfunction

  function automatic keep_t beat_keep(int length, int beat);
    int beats = (length + CELL_BYTES - 1) / CELL_BYTES;
    int tail = length - CELL_BYTES * (beats - 1);
    keep_t all_bytes = '1;
    if (beat < beats - 1) return all_bytes;
    return tail == CELL_BYTES ? all_bytes : ~(all_bytes << tail);
  endfunction

  function automatic data_t keep_mask(keep_t keep);
    data_t mask;
    for (int lane = 0; lane < KEEP_W; lane++) mask[8*lane+:8] = {8{keep[lane]}};
    return mask;
  endfunction

  // APB, driven and sampled at the falling edge, so the values seen are the
  // ones the next rising edge takes
  task automatic apb(bit write, int addr, int data, output int rdata, output bit slverr);
    int waited = 0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = 16'(addr);
    pwdata = data;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    while (pready !== 1'b1) begin
      @(negedge clk);
      waited++;
      if (waited > 1000) begin
        $display("TEST FAILED: APB transfer to 0x%04h never ended", addr);
        $finish;
      end
    end
    rdata = prdata;
    slverr = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_write(int addr, int data);
    int rdata;
    bit slverr;
    apb(1'b1, addr, data, rdata, slverr);
    if (slverr) error($sformatf("write of 0x%04h completed with o_pslverr", addr));
  endtask

  task automatic reg_read(int addr, output int data);
    bit slverr;
    apb(1'b0, addr, 0, data, slverr);
    if (slverr) error($sformatf("read of 0x%04h completed with o_pslverr", addr));
  endtask

  task automatic reg_expect(int addr, int expected, string name);
    int data;
    reg_read(addr, data);
    if (data !== expected) error($sformatf("%s reads 0x%08h, expected 0x%08h", name, data, expected));
  endtask

  task automatic create_queue(int qid, int port, int cls);
    int data;
    int polls = 0;
    reg_write(REG_CMD_ARG0, qid | port << 16 | cls << 24);
    reg_write(REG_CMD_ARG1, MTU_BYTES);
    reg_write(REG_CMD, 1);
    do begin
      reg_read(REG_CMD_CPL, data);
      polls++;
    end while (data[31] == 1'b0 && polls < 100);
    if (data[31] == 1'b0 || data[3:0] != 0) error($sformatf("create of queue %0d: completion 0x%08h", qid, data));
  endtask

  task automatic write_group(int group, logic [NUM_PORTS-1:0] members);
    reg_write(REG_GROUP_INDEX, group);
    reg_write(REG_GROUP_MEMBERS, int'(members));
    groups[group] = members;
  endtask

  // Expected admission requests of a packet, copies in ascending port order
  function automatic void expect_requests(int seq);
    packet_t packet = packets[seq];
    expect_req_t entry;
    int member_count = 0;
    int issued = 0;
    entry.seq = seq;
    entry.req.iport = port_t'(packet.iport);
    entry.req.prio = prio_t'(packet.prio);
    entry.req.cells = pkt_cells_t'((packet.length + CELL_BYTES - 1) / CELL_BYTES);
    entry.req.ecn_capable = 1'b0;
    if (!packet.mcast) begin
      entry.port = -1;
      entry.req.qid = qid_t'(packet.dest);
      entry.req.mcast = 1'b0;
      entry.req.copy_first = 1'b1;
      entry.req.copy_last = 1'b1;
      expect_reqs.push_back(entry);
      return;
    end
    for (int port = 0; port < NUM_PORTS; port++) member_count += int'(groups[packet.dest][port]);
    if (member_count == 0) begin
      empty_group_drops++;
      return;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (groups[packet.dest][port]) begin
        entry.port = port;
        entry.req.qid = qid_t'(mcast_queue_of[port][packet.prio]);
        entry.req.mcast = 1'b1;
        entry.req.copy_first = issued == 0;
        entry.req.copy_last = issued == member_count - 1;
        expect_reqs.push_back(entry);
        issued++;
      end
    end
  endfunction

  // Ingress driver: one packet after another, with random gaps
  int gap_per_mille;

  initial begin
    forever begin
      @(negedge clk);
      if (send_queue.size() == 0 || !rst_n) continue;
      begin
        automatic packet_t packet = send_queue.pop_front();
        automatic int seq = send_seq_queue.pop_front();
        automatic int beats = (packet.length + CELL_BYTES - 1) / CELL_BYTES;
        automatic int last_beat = packet.malformed ? beats - 2 : beats - 1;
        // A beat is taken at the rising edge after a falling edge that sees
        // o_s_tready high, because the ready does not depend on the valid
        for (int beat = 0; beat <= last_beat; beat++) begin
          while (gap_per_mille > 0 && $urandom_range(0, 999) < gap_per_mille) @(negedge clk);
          s_tvalid = 1'b1;
          s_tdata = beat_data(seq, packet.length, beat);
          s_tkeep = beat_keep(packet.length, beat);
          s_tlast = beat == last_beat;
          s_tuser = '{
              ipv6: 1'b0,
              hdr_offset: '0,
              ecn_capable: 1'b0,
              length: len_t'(packet.length),
              prio: prio_t'(packet.prio),
              iport: port_t'(packet.iport),
              dest: qid_t'(packet.dest),
              mcast: packet.mcast
          };
          while (s_tready !== 1'b1) @(negedge clk);
          @(negedge clk);
          s_tvalid = 1'b0;
        end
      end
    end
  end

  task automatic send(bit mcast, int dest, int iport, int prio, int length, bit malformed = 1'b0);
    packet_t packet;
    int seq = next_seq++;
    packet.mcast = mcast;
    packet.dest = dest;
    packet.iport = iport;
    packet.prio = prio;
    packet.length = length;
    packet.malformed = malformed;
    packet.admitted = 0;
    packet.received = 0;
    packet.flushed = 0;
    packet.last_qid = -1;
    packet.shared_released = 1'b0;
    packets[seq] = packet;
    if (malformed) malformed_sent++;
    expect_requests(seq);
    send_queue.push_back(packet);
    send_seq_queue.push_back(seq);
  endtask

  // MACs with random ready
  always @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      m_tready[port] <= !ready_hold && $urandom_range(0, 999) < ready_per_mille[port];
    end
  end

  // Egress reassembly and checks
  int rx_seq[NUM_PORTS];
  int rx_beat[NUM_PORTS];
  bit rx_active[NUM_PORTS];

  always @(posedge clk) begin
    if (rst_n && m_tvalid === 1'b1) begin
      automatic int port = int'(m_tdest);
      automatic int seq;
      automatic int length;
      if (!rx_active[port]) begin
        rx_active[port] = 1'b1;
        rx_seq[port] = int'(m_tdata[31:0]);
        rx_beat[port] = 0;
      end
      seq = rx_seq[port];
      if (!packets.exists(seq)) begin
        error($sformatf("port %0d: packet with unknown sequence number %0d", port, seq));
        rx_active[port] = !m_tlast;
      end else begin
        length = packets[seq].length;
        if (((m_tdata ^ beat_data(seq, length, rx_beat[port])) & keep_mask(m_tkeep)) !== '0)
          error($sformatf("port %0d: seq %0d beat %0d data differs", port, seq, rx_beat[port]));
        if (m_tkeep !== beat_keep(length, rx_beat[port]))
          error($sformatf("port %0d: seq %0d beat %0d tkeep differs", port, seq, rx_beat[port]));
        if (m_tlast !== (rx_beat[port] == (length + CELL_BYTES - 1) / CELL_BYTES - 1))
          error($sformatf("port %0d: seq %0d tlast on beat %0d", port, seq, rx_beat[port]));
        rx_beat[port]++;
        if (m_tlast) begin
          automatic int qid;
          rx_active[port] = 1'b0;
          copies_received++;
          packets[seq].received++;
          if (!expect_at_port[port].exists(seq)) begin
            error($sformatf("port %0d: seq %0d was not admitted there, or left twice", port, seq));
          end else begin
            qid = expect_at_port[port][seq];
            expect_at_port[port].delete(seq);
            if (queue_expect[qid].size() == 0 || queue_expect[qid][0] != seq)
              error($sformatf("port %0d: seq %0d out of order in queue %0d", port, seq, qid));
            else void'(queue_expect[qid].pop_front());
          end
        end
      end
    end
  end

  // Occupancy events: decisions against the expected requests, and releases
  always @(posedge clk) begin
    if (rst_n) cycle++;
    if (rst_n && occ_adm_valid === 1'b1) begin
      automatic expect_req_t entry;
      if (expect_reqs.size() == 0) begin
        error($sformatf("decision %p without a request", occ_adm));
      end else begin
        entry = expect_reqs.pop_front();
        if (occ_adm.req !== entry.req)
          error($sformatf("request %p, expected %p (seq %0d)", occ_adm.req, entry.req, entry.seq));
        adm_code_count[occ_adm.verdict.code]++;
        if (adm_admitted(occ_adm.verdict.code)) begin
          automatic int port = entry.port >= 0 ? entry.port : int'(occ_adm.req.qid) / NUM_CLASSES;
          automatic int qid = int'(occ_adm.req.qid);
          packets[entry.seq].admitted++;
          copies_admitted++;
          if (!queue_adm_copies.exists(qid)) queue_adm_copies[qid] = 0;
          queue_adm_copies[qid]++;
          if (packets[entry.seq].malformed) begin
            if (packets[entry.seq].admitted == 1) malformed_admitted++;
          end else begin
            expect_at_port[port][entry.seq] = qid;
            queue_expect[qid].push_back(entry.seq);
          end
          if (occ_adm.req.mcast && packets[entry.seq].admitted == 1) begin
            mcast_packets_held++;
            if (packets[entry.seq].malformed) malformed_mcast_held++;
          end
          if (!occ_adm.req.mcast) unicast_admitted++;
        end else begin
          verdict_drops++;
          if (lossless_prio[occ_adm.req.prio]) begin
            lossless_drops++;
            $display("lossless drop at cycle %0d: %p (seq %0d)", cycle, occ_adm, entry.seq);
          end
          if (occ_adm.req.mcast && !occ_adm.req.copy_first && packets[entry.seq].admitted > 0)
            mid_replication_drops++;
        end
      end
    end
    if (rst_n && occ_rel_valid === 1'b1) begin
      automatic int qid = int'(occ_rel.qid);
      if (occ_rel.rel_queue) begin
        if (!queue_rel_copies.exists(qid)) queue_rel_copies[qid] = 0;
        queue_rel_copies[qid]++;
      end
      if (occ_rel.rel_queue && occ_rel.rel_shared) rel_both++;
      else if (occ_rel.rel_queue) begin
        rel_queue_only++;
        if (flush_queue.exists(qid)) note_flushed(qid);
      end
      else if (occ_rel.rel_shared) begin
        rel_shared_only++;
        match_shared_release(occ_rel);
      end else error("release event with neither share");
    end
  end

  // Queues of a disabled port send nothing, so each of their queue releases
  // discards the oldest copy by a flush
  function automatic void note_flushed(int qid);
    int seq;
    if (queue_expect[qid].size() == 0) begin
      error($sformatf("queue release of flushed queue %0d, which holds no copy", qid));
      return;
    end
    seq = queue_expect[qid].pop_front();
    packets[seq].flushed++;
    packets[seq].last_qid = qid;
    copies_flushed++;
    foreach (expect_at_port[port]) expect_at_port[port].delete(seq);
  endfunction

  // A shared release belongs to a multicast packet whose admitted copies have
  // all left or been flushed, the oldest such packet with the same pair and
  // cells. A packet whose copies end with a flush is released with the
  // flushed copy's queue.
  function automatic void match_shared_release(occ_rel_t release_event);
    foreach (packets[seq]) begin
      if (packets[seq].mcast && !packets[seq].malformed && !packets[seq].shared_released
          && packets[seq].admitted > 0
          && packets[seq].received + packets[seq].flushed == packets[seq].admitted
          && (packets[seq].flushed == 0 || packets[seq].last_qid == int'(release_event.qid))
          && packets[seq].iport == int'(release_event.iport) && packets[seq].prio == int'(release_event.prio)
          && (packets[seq].length + CELL_BYTES - 1) / CELL_BYTES == int'(release_event.cells)) begin
        packets[seq].shared_released = 1'b1;
        return;
      end
    end
    error($sformatf("shared release (queue %0d, port %0d, priority %0d, %0d cells) before every copy of its packet was done",
                    release_event.qid, release_event.iport, release_event.prio, release_event.cells));
  endfunction

  // Wait until everything sent has been decided, has left or was dropped
  // Copies outstanding while none arrives for STALL_CYCLES also end the wait,
  // which catches a block that stopped long before the idle limit
  task automatic wait_idle(int limit = 200000);
    int waited = 0;
    int stalled = 0;
    int received = copies_received;
    int outstanding;
    do begin
      repeat (100) @(posedge clk);
      waited += 100;
      stalled = copies_received == received ? stalled + 100 : 0;
      received = copies_received;
      outstanding = 0;
      foreach (expect_at_port[port]) outstanding += expect_at_port[port].size();
    end while ((send_queue.size() != 0 || expect_reqs.size() != 0 || outstanding != 0) && waited < limit
               && !(outstanding != 0 && stalled >= STALL_CYCLES));
    if (waited >= limit || outstanding != 0 && stalled >= STALL_CYCLES) begin
      $display("TEST FAILED: %s: not idle after %0d cycles (no copy for %0d), %0d copies outstanding, %0d requests expected",
               test_name, waited, stalled, outstanding, expect_reqs.size());
      $finish;
    end
    repeat (300) @(posedge clk);
  endtask

  // Idle checks: cells conserved, releases match the admitted copies
  task automatic check_idle();
    int data;
    int polls = 0;
    // The free engine returns the chains of the last packets two cycles per
    // cell, so the free count is polled for a while
    reg_read(REG_STATUS, data);
    while (data[30:16] != 15'(NUM_CELLS) && polls < 50) begin
      repeat (100) @(posedge clk);
      reg_read(REG_STATUS, data);
      polls++;
    end
    if (data[30:16] != 15'(NUM_CELLS)) begin
      error($sformatf("%0d cells free at idle, expected %0d", data[30:16], NUM_CELLS));
      for (int index = 0; index < NUM_CELLS; index++) begin
        if (dut.u_cell_buffer.held_r[index]) $display("  cell %0d held", index);
        if (dut.u_cell_buffer.u_refs.live_r[index])
          $display("  multicast packet at cell %0d not retired, %0d copies left", index, copies_left(index));
      end
    end
    foreach (queue_adm_copies[qid]) begin
      int released = queue_rel_copies.exists(qid) ? queue_rel_copies[qid] : 0;
      if (released != queue_adm_copies[qid])
        error($sformatf("queue %0d: %0d copies admitted, %0d queue releases", qid, queue_adm_copies[qid], released));
    end
    foreach (queue_rel_copies[qid]) begin
      if (!queue_adm_copies.exists(qid)) error($sformatf("queue %0d released and never admitted", qid));
    end
    // A malformed multicast packet releases its last copy with both shares
    if (rel_both != unicast_admitted + malformed_mcast_held)
      error($sformatf("%0d releases of both shares, %0d unicast packets and %0d malformed multicast packets admitted",
                      rel_both, unicast_admitted, malformed_mcast_held));
    if (rel_shared_only != mcast_packets_held - malformed_mcast_held)
      error($sformatf("%0d shared releases, %0d multicast packets held", rel_shared_only,
                      mcast_packets_held - malformed_mcast_held));
    if (rel_queue_only != copies_admitted - unicast_admitted - malformed_mcast_held)
      error($sformatf("%0d copy releases, %0d expected", rel_queue_only,
                      copies_admitted - unicast_admitted - malformed_mcast_held));
    if (copies_received != copies_admitted - copies_of_malformed() - copies_flushed)
      error($sformatf("%0d copies received, %0d expected", copies_received,
                      copies_admitted - copies_of_malformed() - copies_flushed));
    reg_expect(REG_DROP_COUNT, int'(verdict_drops + empty_group_drops + malformed_admitted), "DROP_COUNT");
    reg_expect(REG_LEN_ERROR_COUNT, int'(malformed_sent), "LEN_ERROR_COUNT");
  endtask

  // Count of a multicast packet in the count RAM of its bank
  function automatic int copies_left(int cell_num);
    case (cell_num % 4)
      0: return int'(dut.u_cell_buffer.u_refs.g_left_bank[0].u_left_ram.g_array.mem_r[cell_num/4]);
      1: return int'(dut.u_cell_buffer.u_refs.g_left_bank[1].u_left_ram.g_array.mem_r[cell_num/4]);
      2: return int'(dut.u_cell_buffer.u_refs.g_left_bank[2].u_left_ram.g_array.mem_r[cell_num/4]);
      default: return int'(dut.u_cell_buffer.u_refs.g_left_bank[3].u_left_ram.g_array.mem_r[cell_num/4]);
    endcase
  endfunction

  function automatic longint copies_of_malformed();
    longint count = 0;
    foreach (packets[seq]) if (packets[seq].malformed) count += packets[seq].admitted;
    return count;
  endfunction

  // Setup shared by the tests
  task automatic setup(bit lossless_split);
    int data;
    do reg_read(REG_STATUS, data); while (data[0] == 1'b0);

    for (int port = 0; port < NUM_PORTS; port++) begin
      reg_write(REG_PORT_CFG + 4 * port, 'h1401);
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        create_queue(port * NUM_CLASSES + cls, port, cls);
        mcast_queue_of[port][cls] = MCAST_QUEUE_BASE + port * NUM_CLASSES + cls;
        create_queue(mcast_queue_of[port][cls], port, cls);
      end
    end
    // One multicast queue is left dead, so its copies are dropped as disabled
    mcast_queue_of[NUM_PORTS-1][1] = DEAD_QUEUE;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        reg_write(REG_MCAST_QUEUE + 32 * port + 4 * cls, MCAST_QUEUE_EN | mcast_queue_of[port][cls]);
      end
    end

    // Lossless priorities 5 and 6 in pool 1 with headroom, and the rest of
    // the buffer for the lossy pool
    if (lossless_split) begin
      for (int prio = 5; prio <= 6; prio++) begin
        lossless_prio[prio] = 1'b1;
        reg_write(REG_PRIO_MAP + 32 * prio, 'h101);
        reg_write(REG_XOFF + 32 * prio, NUM_CELLS / 64);
        reg_write(REG_HEADROOM + 32 * prio, NUM_CELLS / 256);
      end
      reg_write(REG_POOL_SIZE + 4, NUM_CELLS / 8);
      reg_write(REG_POOL_SIZE, NUM_CELLS - NUM_CELLS / 8 - 2 * NUM_PORTS * (NUM_CELLS / 256));
    end

    // Groups: 0 stays empty, 1 has every port, 2 one port, the rest random
    write_group(1, '1);
    write_group(2, 16'h0100);
    for (int group = 3; group < NUM_TEST_GROUPS; group++) begin
      logic [NUM_PORTS-1:0] members;
      int size = $urandom_range(1, NUM_PORTS);
      members = '0;
      while ($countones(members) < size) members[$urandom_range(0, NUM_PORTS - 1)] = 1'b1;
      write_group(group, members);
    end
    reg_write(REG_CTRL, 1);
    $display("setup done at cycle %0d", cycle);
  endtask

  function automatic int random_length();
    int roll = $urandom_range(0, 99);
    if (roll < 40) return $urandom_range(64, 128);
    if (roll < 75) return $urandom_range(129, 1500);
    return $urandom_range(1501, MTU_BYTES);
  endfunction

  // Registers of the two windows
  task automatic test_registers();
    int data;
    bit slverr;
    reg_expect(REG_MCAST_QUEUE + 32 * 15 + 4 * 7, 0, "MCAST_QUEUE[15][7] after reset");
    reg_write(REG_MCAST_QUEUE, MCAST_QUEUE_EN | 'h111);
    reg_write(REG_MCAST_QUEUE + 4, MCAST_QUEUE_EN | 'h222);
    reg_expect(REG_GROUP_INDEX, 0, "GROUP_INDEX after reset");
    reg_expect(REG_GROUP_MEMBERS, 0, "GROUP_MEMBERS of group 0 after reset");
    reg_write(REG_GROUP_INDEX, 'hFFFF_F3FF);
    reg_expect(REG_GROUP_INDEX, 'h3FF, "GROUP_INDEX");
    reg_expect(REG_GROUP_MEMBERS, 0, "GROUP_MEMBERS of group 1023 after reset");
    reg_write(REG_GROUP_MEMBERS, 'h1234_A5C3);
    reg_expect(REG_GROUP_MEMBERS, 'hA5C3, "GROUP_MEMBERS of group 1023");
    reg_write(REG_GROUP_INDEX, 7);
    reg_expect(REG_GROUP_MEMBERS, 0, "GROUP_MEMBERS of group 7");
    reg_write(REG_MCAST_QUEUE + 32 * 3 + 4 * 6, 'hFFFF_FABC);
    reg_expect(REG_MCAST_QUEUE + 32 * 3 + 4 * 6, 'h8ABC, "MCAST_QUEUE[3][6]");
    reg_expect(REG_MCAST_QUEUE + 32 * 3 + 4 * 5, 0, "MCAST_QUEUE[3][5] after reset");

    // Only enabled entries hold their queue against the other ports
    apb(1'b1, REG_MCAST_QUEUE + 32 * 5, MCAST_QUEUE_EN | 'h111, data, slverr);
    if (!slverr) error("MCAST_QUEUE[5][0] was enabled on the queue of MCAST_QUEUE[0][0]");
    reg_expect(REG_MCAST_QUEUE + 32 * 5, 0, "MCAST_QUEUE[5][0] after a refused write");
    reg_write(REG_MCAST_QUEUE + 32 * 5, 'h111);
    reg_expect(REG_MCAST_QUEUE + 32 * 5, 'h111, "MCAST_QUEUE[5][0] written disabled");
    reg_write(REG_MCAST_QUEUE + 32 * 5 + 4, MCAST_QUEUE_EN | 'h111);
    reg_expect(REG_MCAST_QUEUE + 32 * 5 + 4, 'h8111, "MCAST_QUEUE[5][1]");
    reg_write(REG_MCAST_QUEUE + 32 * 9 + 4 * 6, 'hABC);
    reg_write(REG_MCAST_QUEUE + 32 * 3 + 4 * 6, 'h7ABC);
    reg_expect(REG_MCAST_QUEUE + 32 * 3 + 4 * 6, 'hABC, "MCAST_QUEUE[3][6] disabled");
    reg_write(REG_MCAST_QUEUE + 32 * 9 + 4 * 6, MCAST_QUEUE_EN | 'hABC);
    apb(1'b1, REG_MCAST_QUEUE + 32 * 3 + 4 * 6, MCAST_QUEUE_EN | 'hABC, data, slverr);
    if (!slverr) error("MCAST_QUEUE[3][6] took back the queue that MCAST_QUEUE[9][6] enabled");
    reg_expect(REG_MCAST_QUEUE + 32 * 3 + 4 * 6, 'hABC, "MCAST_QUEUE[3][6] after a refused write");
    apb(1'b0, REG_GROUP_INDEX + 8, 0, data, slverr);
    if (!slverr || data != 0) error("read of an unmapped group window word did not fail");
    apb(1'b1, REG_GROUP_INDEX + 'h3C, 1, data, slverr);
    if (!slverr) error("write of an unmapped group window word did not fail");
    reg_expect(REG_MCAST_QUEUE, 'h8111, "MCAST_QUEUE[0][0]");
    reg_expect(REG_MCAST_QUEUE + 4, 'h8222, "MCAST_QUEUE[0][1]");
    reg_write(REG_GROUP_INDEX, 'h3FF);
    reg_write(REG_GROUP_MEMBERS, 0);
  endtask

  // Random mixes of unicast and multicast with random ready
  task automatic test_random(int count);
    for (int port = 0; port < NUM_PORTS; port++) ready_per_mille[port] = $urandom_range(200, 1000);
    gap_per_mille = 100;
    for (int index = 0; index < count; index++) begin
      int prio = $urandom_range(0, NUM_CLASSES - 1);
      int iport = $urandom_range(0, NUM_PORTS - 1);
      int length = random_length();
      bit malformed = length > CELL_BYTES && $urandom_range(0, 99) < 3;
      if ($urandom_range(0, 99) < 50) begin
        send(1'b1, $urandom_range(0, NUM_TEST_GROUPS - 1), iport, prio, length, malformed);
      end else begin
        send(1'b0, $urandom_range(0, NUM_PORTS - 1) * NUM_CLASSES + prio, iport, prio, length, malformed);
      end
      while (send_queue.size() > 8) @(posedge clk);
      if (index % 200 == 199) $display("%0d packets sent by cycle %0d", index + 1, cycle);
      if (index % 500 == 499) begin
        for (int port = 0; port < NUM_PORTS; port++) ready_per_mille[port] = $urandom_range(50, 1000);
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) ready_per_mille[port] = 1000;
    wait_idle();
  endtask

  // Flushes that end multicast packets while the egress reports a release in
  // almost every cycle. Port 0 is disabled, so the copies of group {0, 1} for
  // port 0 wait in its queues until a flush discards them, after their port 1
  // copies have left. Each flushed copy is the last of its packet, and its
  // queue release must come before the packet's shared release.
  task automatic test_flush(int count);
    int data;
    int group = NUM_TEST_GROUPS;

    reg_write(REG_PORT_CFG, 'h1400);
    write_group(group, 16'h0003);
    for (int index = 0; index < count; index++) begin
      send(1'b1, group, $urandom_range(0, NUM_PORTS - 1), $urandom_range(0, NUM_CLASSES - 1),
           $urandom_range(64, 3 * CELL_BYTES));
      while (send_queue.size() > 8) @(posedge clk);
    end
    while (send_queue.size() != 0 || expect_reqs.size() != 0 || expect_at_port[1].size() != 0) @(posedge clk);
    repeat (200) @(posedge clk);
    if (expect_at_port[0].size() == 0) error("no copy waits on the disabled port");

    // One-beat unicast packets to ports 2 to 15 keep the egress busy
    fork
      while (!flush_traffic_stop) begin
        send(1'b0, $urandom_range(2, NUM_PORTS - 1) * NUM_CLASSES + $urandom_range(0, NUM_CLASSES - 1),
             $urandom_range(0, NUM_PORTS - 1), $urandom_range(0, NUM_CLASSES - 1), 64);
        while (send_queue.size() > 4) @(posedge clk);
      end
    join_none
    repeat (500) @(posedge clk);
    for (int prio = 0; prio < NUM_CLASSES; prio++) begin
      int polls = 0;
      flush_queue[mcast_queue_of[0][prio]] = 1'b1;
      reg_write(REG_CMD_ARG0, mcast_queue_of[0][prio]);
      reg_write(REG_CMD, 4);
      do begin
        reg_read(REG_CMD_CPL, data);
        polls++;
      end while (data[31] == 1'b0 && polls < 1000);
      // A flush that never completes stalls every later step, so it ends the test
      if (data[31] == 1'b0) begin
        $display("TEST FAILED: flush of queue %0d did not complete", mcast_queue_of[0][prio]);
        $finish;
      end
      if (data[3:0] != 0) error($sformatf("flush of queue %0d: completion 0x%08h", mcast_queue_of[0][prio], data));
      repeat (50) @(posedge clk);
    end
    flush_traffic_stop = 1'b1;
    wait_idle();
    if (expect_at_port[0].size() != 0) error($sformatf("%0d copies left on port 0 after the flushes", expect_at_port[0].size()));
  endtask

  // Buffer exhaustion while packets are being replicated: egress held, large
  // multicast packets to wide groups until cells and descriptors run out,
  // with lossy and lossless copies mixed
  task automatic test_exhaust(int count);
    int lossless_cells[2][NUM_CLASSES];
    lossless_cells = '{default: 0};
    gap_per_mille = 0;
    ready_hold = 1'b1;

    // One-cell packets to every port first, which use up the descriptors
    // that lossy copies may take long before the cells, then a drain
    for (int index = 0; index < count / 3; index++) begin
      send(1'b1, 1, $urandom_range(2, NUM_PORTS - 1), $urandom_range(0, 4), $urandom_range(64, 128));
      while (send_queue.size() > 4) @(posedge clk);
    end
    while (send_queue.size() != 0 || expect_reqs.size() != 0) @(posedge clk);
    repeat (200) @(posedge clk);
    ready_hold = 1'b0;
    wait_idle();
    ready_hold = 1'b1;

    // Then longer packets, which use up the cells of the lossy pool
    for (int index = 0; index < count; index++) begin
      int prio = $urandom_range(0, 99) < 30 ? 5 + $urandom_range(0, 1) : $urandom_range(0, 4);
      int length = $urandom_range(0, 1) == 0 ? $urandom_range(64, 256) : $urandom_range(1024, MTU_BYTES);
      // Lossless traffic stays within the pool and headroom of one pair
      if (lossless_prio[prio]) begin
        length = $urandom_range(64, 512);
        // A packet of up to four cells then always fits in the shared part
        // or the headroom, however the earlier ones were placed
        if (lossless_cells[index%2][prio] + 4 > NUM_CELLS / 64 + 1) continue;
        lossless_cells[index%2][prio] += (length + CELL_BYTES - 1) / CELL_BYTES;
        send($urandom_range(0, 1), $urandom_range(0, 1) ? 2 : 5 * NUM_CLASSES + prio, index % 2, prio, length);
      end else begin
        send(1'b1, $urandom_range(1, NUM_TEST_GROUPS - 1), $urandom_range(2, NUM_PORTS - 1), prio, length);
      end
      while (send_queue.size() > 4) @(posedge clk);
      if (index % 200 == 199) $display("%0d packets sent by cycle %0d", index + 1, cycle);
    end
    while (send_queue.size() != 0 || expect_reqs.size() != 0) @(posedge clk);
    repeat (200) @(posedge clk);
    ready_hold = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) ready_per_mille[port] = $urandom_range(300, 1000);
    wait_idle();
  endtask

  // Start of every test: counts, reset and watchdog
  task automatic start();
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors = 0;
    cycle = 0;
    next_seq = 0;
    ready_hold = 1'b0;
    gap_per_mille = 0;
    foreach (groups[group]) groups[group] = '0;
    foreach (lossless_prio[prio]) lossless_prio[prio] = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      ready_per_mille[port] = 1000;
      rx_active[port] = 1'b0;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $display(
            "TEST FAILED: watchdog: %0d packets sent, %0d waiting to be sent, %0d requests expected, %0d copies received",
            next_seq, send_queue.size(), expect_reqs.size(), copies_received);
        $finish;
      end
    join_none
  endtask

  task automatic end_test();
    $display("MEASURED mcast_%s: %0d cycles", test_name, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  // Test selection
  function automatic string chosen_test();
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "random";
    return name;
  endfunction

  function automatic int packet_count();
    int count;
    if (!$value$plusargs("packets=%d", count)) count = 2000;
    return count;
  endfunction

  // One process per test, because Verilator inlines every task that a process
  // calls and one process holding all of them compiled for minutes
  initial begin
    if (chosen_test() == "registers") begin
      test_name = chosen_test();
      start();
      test_registers();
      end_test();
    end
  end

  initial begin
    if (chosen_test() == "flush_busy") begin
      test_name = chosen_test();
      start();
      setup(1'b0);
      test_flush(packet_count());
      $display("MEASURED mcast_flush_busy: %0d copies flushed, %0d received, %0d shared releases",
               copies_flushed, copies_received, rel_shared_only);
      if (copies_flushed == 0) error("no copy was flushed");
      check_idle();
      end_test();
    end
  end

  initial begin
    if (chosen_test() == "exhaust") begin
      test_name = chosen_test();
      start();
      setup(1'b1);
      test_exhaust(packet_count());
      $display(
          "MEASURED mcast_exhaust: %0d copies admitted, %0d dropped (%0d buffer, %0d pool, %0d queue, %0d descriptors), %0d dropped after an earlier copy of their packet was admitted, %0d lossless drops",
          copies_admitted, verdict_drops, adm_code_count[ADM_DROP_BUFFER],
          adm_code_count[ADM_DROP_POOL], adm_code_count[ADM_DROP_QUEUE],
          adm_code_count[ADM_DROP_DESC], mid_replication_drops, lossless_drops);
      if (lossless_drops != 0) error($sformatf("%0d lossless copies dropped", lossless_drops));
      if (adm_code_count[ADM_DROP_POOL] == 0 || adm_code_count[ADM_DROP_DESC] == 0)
        error("the lossy pool or the descriptors never ran out");
      if (mid_replication_drops == 0)
        error("no copy was dropped after an earlier copy of its packet was admitted");
      check_idle();
      end_test();
    end
  end

  // Any other name runs the random test
  initial begin
    if (!(chosen_test() inside {"registers", "flush_busy", "exhaust"})) begin
      test_name = chosen_test();
      start();
      setup(1'b0);
      test_random(packet_count());
      $display(
          "MEASURED mcast_random: %0d packets, %0d copies admitted, %0d received, %0d dropped, %0d empty group, %0d malformed",
          next_seq, copies_admitted, copies_received, verdict_drops, empty_group_drops,
          malformed_sent);
      if (empty_group_drops == 0 || copies_received == 0)
        error("no empty group or no copy received");
      check_idle();
      end_test();
    end
  end

endmodule
