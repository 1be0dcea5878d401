// Egress unit testbench with a cell memory model and a scoreboard per node
module tb_egress;
  import gtm_pkg::*;

  localparam int TB_CELLS = 4096;
  localparam int MAX_PKTS = 200000;

  int unsigned cycles_total;
  int unsigned num_pkts;
  int unsigned pause_on;
  int unsigned strict_order;
  int unsigned small_only;
  int unsigned stall_pct;
  int unsigned deq_pct;
  int unsigned pause_on_rate;
  int unsigned pause_off_rate;
  int unsigned full_ready;
  int unsigned num_ports_used;
  int unsigned reset_at;
  int unsigned fixed_len;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic deq_valid;
  deq_t deq;
  logic pend_free_valid;
  node_t pend_free_node;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pause;
  logic rd_bank_nxt_valid;
  bank_t rd_bank_nxt;
  logic rd_valid;
  cell_t rd_cell;
  logic rd_stall_nxt;
  data_t rd_data;
  cell_t rd_next;
  logic free_valid;
  cell_t free_cell;
  logic rel_valid;
  rel_t rel;
  logic done_valid;
  copy_done_t done;
  logic m_tvalid;
  port_t m_tdest;
  data_t m_tdata;
  keep_t m_tkeep;
  logic m_tlast;
  logic [NUM_PORTS-1:0] m_tready;
  logic init_done;

  gtm_egress dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_deq_valid(deq_valid),
      .i_deq(deq),
      .o_pend_free_valid(pend_free_valid),
      .o_pend_free_node(pend_free_node),
      .i_pause(pause),
      .i_hold(1'b0),
      .o_rd_bank_nxt_valid(rd_bank_nxt_valid),
      .o_rd_bank_nxt(rd_bank_nxt),
      .o_rd_valid(rd_valid),
      .o_rd_cell(rd_cell),
      .i_rd_stall_nxt(rd_stall_nxt),
      .i_rd_data(rd_data),
      .i_rd_next(rd_next),
      .o_free_valid(free_valid),
      .o_free_cell(free_cell),
      .o_rel_valid(rel_valid),
      .o_rel(rel),
      .o_done_valid(done_valid),
      .o_done(done),
      .o_m_tvalid(m_tvalid),
      .o_m_tdest(m_tdest),
      .o_m_tdata(m_tdata),
      .o_m_tkeep(m_tkeep),
      .o_m_tlast(m_tlast),
      .i_m_tready(m_tready),
      .o_init_done(init_done)
  );

  // Cell memory
  data_t mem_data[TB_CELLS];
  cell_t mem_next[TB_CELLS];
  bit cell_held[TB_CELLS];
  cell_t free_list[$];

  // Packets
  typedef struct {
    int   id;
    longint deq_cycle;
    deq_t deq;
    int   ncells;
    cell_t cells[$];
    data_t expect_beat[2];
  } pkt_s;

  // ECN marks: packets marked, and how many had the mark in their second beat
  int n_marked;
  int n_marked_second;
  int n_unmarkable;

  function automatic logic [7:0] pkt_byte(pkt_s pk, int index);
    return mem_data[pk.cells[index/128]][8*(index%128)+:8];
  endfunction

  function automatic void set_pkt_byte(ref data_t beats[2], input int index, input logic [7:0] value);
    beats[index/128][8*(index%128)+:8] = value;
  endfunction

  // IPv4 header checksum over 20 bytes, recomputed in full
  function automatic logic [15:0] ipv4_checksum(logic [7:0] header[20]);
    logic [31:0] sum = 0;
    for (int word = 0; word < 10; word++) begin
      if (word != 5) sum += {header[2*word], header[2*word+1]};
    end
    while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
    return ~sum[15:0];
  endfunction

  // Give a marked packet an IP header and work out its first two beats as they
  // must leave: CE set and, for IPv4, the checksum recomputed over the header.
  function automatic void mark_packet(ref pkt_s pk);
    int h = int'(pk.deq.desc.hdr_offset);
    logic [7:0] header[20];
    logic [15:0] checksum;
    for (int b = 0; b < 2; b++) begin
      pk.expect_beat[b] = b < pk.ncells ? mem_data[pk.cells[b]] : '0;
    end
    if (!pk.deq.desc.mark) return;
    // A header the packet does not hold, or an IPv4 checksum across the beats
    if (h + (pk.deq.desc.ipv6 ? 2 : 12) > int'(pk.deq.desc.length) ||
        (!pk.deq.desc.ipv6 && h == 117)) begin
      n_unmarkable++;
      return;
    end
    n_marked++;
    if (h + 1 >= 128 || (!pk.deq.desc.ipv6 && h + 10 >= 128)) n_marked_second++;
    if (pk.deq.desc.ipv6) begin
      set_pkt_byte(pk.expect_beat, h + 1, pkt_byte(pk, h + 1) | 8'h30);
      return;
    end
    for (int k = 0; k < 20; k++) header[k] = pkt_byte(pk, h + k);
    header[0] = 8'h45;
    header[10] = 8'h00;
    header[11] = 8'h00;
    checksum = ipv4_checksum(header);
    header[10] = checksum[15:8];
    header[11] = checksum[7:0];
    for (int k = 0; k < 20; k++) begin
      mem_data[pk.cells[(h+k)/128]][8*((h+k)%128)+:8] = header[k];
    end
    for (int b = 0; b < 2; b++) begin
      pk.expect_beat[b] = b < pk.ncells ? mem_data[pk.cells[b]] : '0;
    end
    header[1] = header[1] | 8'h03;
    checksum = ipv4_checksum(header);
    set_pkt_byte(pk.expect_beat, h + 1, header[1]);
    set_pkt_byte(pk.expect_beat, h + 10, checksum[15:8]);
    set_pkt_byte(pk.expect_beat, h + 11, checksum[7:0]);
  endfunction

  function automatic data_t beat_out(pkt_s pk, int beat);
    return beat < 2 ? pk.expect_beat[beat] : mem_data[pk.cells[beat]];
  endfunction

  pkt_s pkts[int];
  int node_q[NUM_NODES][$];  // packet ids pending per node, dequeue order
  int port_order[NUM_PORTS][$];  // packet ids not started per port, dequeue order
  int pend_cnt[NUM_NODES];
  int cur_pkt[NUM_PORTS];
  int cur_beat[NUM_PORTS];
  int next_id = 0;
  int sent_pkts = 0;
  int sent_beats = 0;
  int errors = 0;
  int cancels_seen = 0;
  int rels = 0;
  int frees = 0;
  string first_error = "";

  task automatic fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("ERROR t=%0t: %s", $time, msg);
    if (errors > 20) begin
      $display("TEST FAILED: %0d errors, the first %s", errors, first_error);
      $finish;
    end
  endtask

  function automatic int rand_len();
    int r = $urandom_range(0, 99);
    if (fixed_len != 0) return fixed_len;
    if (small_only != 0) return $urandom_range(1, 256);
    if (r < 40) return $urandom_range(1, 128);
    if (r < 60) return $urandom_range(129, 256);
    if (r < 90) return $urandom_range(257, 1600);
    return $urandom_range(1601, 9216);
  endfunction

  // Pause and ready history
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pause_d1, pause_d2;
  logic [NUM_PORTS-1:0] ready_d1;
  logic [NUM_PORTS-1:0] ready_mode[4];
  int ready_pct[NUM_PORTS];

  // Read model
  logic rd_stall_d1;
  logic ann_d1;
  bank_t ann_bank_d1;
  logic stall_d2;

  always_ff @(posedge clk) begin
    rd_stall_d1 <= rd_stall_nxt;
    stall_d2 <= rd_stall_d1;
    ann_d1 <= rd_bank_nxt_valid;
    ann_bank_d1 <= rd_bank_nxt;
    pause_d1 <= pause;
    pause_d2 <= pause_d1;
    ready_d1 <= m_tready;
    if (rd_valid && rst_n) begin
      rd_data <= mem_data[rd_cell];
      rd_next <= mem_next[rd_cell];
      if (!cell_held[rd_cell]) fail($sformatf("read of free cell %0d", rd_cell));
    end else begin
      rd_data <= 'x;
      rd_next <= 'x;
    end
  end

  longint cycle_count = 0;
  longint last_paused[NUM_NODES];
  initial for (int n = 0; n < NUM_NODES; n++) last_paused[n] = -1000000;
  always @(posedge clk) begin
    cycle_count++;
    for (int n = 0; n < NUM_NODES; n++) if (pause[n / NUM_CLASSES][n % NUM_CLASSES]) last_paused[n] = cycle_count;
  end
  int n_order_checks = 0;
  int n_resets = 0;
  int n_take_checks = 0;
  int n_cancel_started = 0;

  // Commit order, seen inside the unit: a packet taken by the fetch engine
  // must be the oldest of its port that is neither committed nor paused.
  bit committed[int];
  always @(posedge clk) if (rst_n) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (dut.cancel[p]) begin
        foreach (port_order[p][k]) begin
          if (pkts[port_order[p][k]].deq.cls == dut.cancel_cls[p]) committed[port_order[p][k]] = 0;
        end
        if (dut.started_valid && dut.started_node == node_of(port_t'(p), dut.cancel_cls[p]))
          n_cancel_started++;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (dut.take[p]) begin
        automatic int sid = -1;
        foreach (port_order[p][k]) begin
          automatic int id = port_order[p][k];
          if (pkts[id].cells[0] == dut.staged[p].first_cell) begin
            sid = id;
            break;
          end
        end
        if (sid < 0) fail($sformatf("port %0d took an unknown packet", p));
        else begin
          if (committed.exists(sid) && committed[sid]) fail($sformatf("packet %0d taken twice", sid));
          foreach (port_order[p][k]) begin
            automatic int id = port_order[p][k];
            if (id == sid) break;
            if (!(committed.exists(id) && committed[id]) && !dut.pause_r[p][pkts[id].deq.cls])
              fail($sformatf("port %0d took %0d ahead of older %0d", p, sid, id));
          end
          committed[sid] = 1;
          n_take_checks++;
        end
      end
    end
  end

  // Event counters inside the unit
  int n_cancel = 0, n_dead = 0, n_drop = 0, n_stall = 0, n_abort = 0;
  always @(posedge clk) if (rst_n) begin
    n_cancel += $countones(dut.cancel);
    n_dead += $countones(dut.u_beats.head_dead);
    n_drop += $countones(dut.u_gate.drop);
    n_abort += $countones(dut.u_fetch.abort);
    n_stall += rd_stall_nxt;
  end

  // Read protocol checks
  // A stall forbids the announcement in its own cycle and so the read in the
  // next one, which leaves that cycle to the cell buffer's free engine.
  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_valid && !(ann_d1 && ann_bank_d1 == cell_bank(rd_cell)))
        fail("read without matching announcement");
      if (rd_valid && rd_stall_d1) fail("read after stall");
      if (rd_bank_nxt_valid && rd_stall_nxt) fail("announcement during stall");
    end
  end

  // Beat arbiter order. The requests are read inside the design, because a
  // port's request also depends on its beat FIFO, and the port granted must
  // be the first requester at or after the one past the last winner, wrapping
  // around. The grant shows as the port of the next beat on the stream.
  int rr_next = 0;
  int rr_expect = -1;
  int n_grant_checks = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_next = 0;
      rr_expect = -1;
    end else begin
      automatic logic [NUM_PORTS-1:0] requests = dut.u_beats.req;
      automatic int winner = -1;
      if (rr_expect >= 0) begin
        if (!m_tvalid || int'(m_tdest) != rr_expect)
          fail($sformatf("beat arbiter granted port %0d, round robin gives port %0d",
                         m_tvalid ? int'(m_tdest) : -1, rr_expect));
        n_grant_checks++;
      end
      for (int k = 0; k < NUM_PORTS && winner < 0; k++) begin
        automatic int p = (rr_next + k) % NUM_PORTS;
        if (requests[p]) winner = p;
      end
      rr_expect = winner;
      if (winner >= 0) rr_next = (winner + 1) % NUM_PORTS;
    end
  end

  // Output checks
  int pend_total;
  int stats_first_paused;

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      automatic bit first_this = 0;
      automatic node_t started_node;
      if (m_tvalid) begin
        automatic int p = m_tdest;
        automatic int id;
        if (!ready_d1[p]) fail($sformatf("beat on port %0d without ready", p));
        if (cur_pkt[p] < 0) begin
          // A first beat is the head of one of the port's nodes
          automatic int found = -1;
          for (int c = 0; c < NUM_CLASSES; c++) begin
            automatic int n = p * NUM_CLASSES + c;
            if (node_q[n].size() > 0) begin
              automatic int hid = node_q[n][0];
              if (m_tdata === beat_out(pkts[hid], 0))
                found = hid;
            end
          end
          if (found < 0) begin
            fail($sformatf("first beat on port %0d matches no node head data=%h keep=%h last=%b", p, m_tdata[63:0], m_tkeep[15:0], m_tlast));
            for (int c = 0; c < NUM_CLASSES; c++) if (node_q[p*NUM_CLASSES+c].size() > 0) $display("  cls %0d head %0d data %h diff %h", c, node_q[p*NUM_CLASSES+c][0], mem_data[pkts[node_q[p*NUM_CLASSES+c][0]].cells[0]][63:0], m_tdata ^ mem_data[pkts[node_q[p*NUM_CLASSES+c][0]].cells[0]]);
          end else begin
            automatic int c = pkts[found].deq.cls;
            cur_pkt[p] = found;
            cur_beat[p] = 0;
            first_this = 1;
            started_node = node_of(port_t'(p), class_t'(c));
            if (pause_d2[p][c]) fail($sformatf("first beat of paused class %0d on port %0d", c, p));
            if (strict_order != 0 && port_order[p][0] != found)
              fail($sformatf("port %0d started packet %0d, oldest is %0d", p, found, port_order[p][0]));
            // Remove from port order. Every older packet still waiting must
            // belong to a class that was paused since this one was dequeued.
            foreach (port_order[p][k]) begin
              if (port_order[p][k] == found) begin
                port_order[p].delete(k);
                break;
              end
              begin
                automatic int older = port_order[p][k];
                automatic int on = p * NUM_CLASSES + pkts[older].deq.cls;
                n_order_checks++;
                if (last_paused[on] < pkts[found].deq_cycle - 3)
                  fail($sformatf("port %0d started %0d ahead of older %0d of unpaused class %0d", p, found, older, pkts[older].deq.cls));
              end
            end
            void'(node_q[started_node].pop_front());
            pend_cnt[started_node]--;
          end
        end
        id = cur_pkt[p];
        if (id >= 0) begin
          automatic int b = cur_beat[p];
          automatic pkt_s pk = pkts[id];
          automatic bit last = (b == pk.ncells - 1);
          automatic keep_t keep_exp;
          automatic int tail = pk.deq.desc.length - 128 * (pk.ncells - 1);
          for (int k = 0; k < KEEP_W; k++) keep_exp[k] = !last || k < tail;
          if (m_tdata !== beat_out(pk, b))
            fail($sformatf("data mismatch port %0d pkt %0d beat %0d", p, id, b));
          if (m_tlast !== last) fail($sformatf("tlast wrong port %0d pkt %0d beat %0d", p, id, b));
          if (m_tkeep !== keep_exp) fail($sformatf("tkeep wrong port %0d pkt %0d beat %0d", p, id, b));
          if (!free_valid || free_cell !== pk.cells[b]) fail("free missing or wrong cell");
          else begin
            if (!cell_held[free_cell]) fail("double free");
            cell_held[free_cell] = 0;
            free_list.push_back(free_cell);
            frees++;
          end
          if (last) begin
            if (!rel_valid) fail("release missing");
            else begin
              rels++;
              if (rel.qid !== pk.deq.qid || rel.iport !== pk.deq.desc.iport ||
                  rel.prio !== pk.deq.desc.prio || rel.cells !== pkt_cells_t'(pk.ncells) ||
                  rel.headroom !== pk.deq.desc.headroom || rel.rel_queue !== 1 ||
                  rel.rel_shared !== 1)
                fail("release fields wrong");
            end
            cur_pkt[p] = -1;
            sent_pkts++;
            pkts.delete(id);
          end else if (rel_valid) fail("release before last beat");
          cur_beat[p] = b + 1;
          sent_beats++;
        end
      end else begin
        if (free_valid) fail("free without beat");
        if (rel_valid) fail("release without beat");
      end
      if (pend_free_valid !== first_this) fail("pend free does not match first beat");
      else if (first_this && pend_free_node !== started_node) fail("pend free node wrong");
    end
  end

  // Stimulus
  initial begin
    int seed;
    if (!$value$plusargs("cycles=%d", cycles_total)) cycles_total = 100000;
    if (!$value$plusargs("pause=%d", pause_on)) pause_on = 0;
    if (!$value$plusargs("strict=%d", strict_order)) strict_order = 0;
    if (!$value$plusargs("small=%d", small_only)) small_only = 0;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 5;
    if (!$value$plusargs("deq=%d", deq_pct)) deq_pct = 60;
    if (!$value$plusargs("pon=%d", pause_on_rate)) pause_on_rate = 3000;
    if (!$value$plusargs("poff=%d", pause_off_rate)) pause_off_rate = 400;
    if (!$value$plusargs("fullready=%d", full_ready)) full_ready = 0;
    if (!$value$plusargs("ports=%d", num_ports_used)) num_ports_used = NUM_PORTS;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("len=%d", fixed_len)) fixed_len = 0;
    deq_valid = 0;
    deq = '0;
    pause = '0;
    m_tready = '0;
    rd_stall_nxt = 0;
    for (int c = 0; c < TB_CELLS; c++) begin
      cell_held[c] = 0;
      free_list.push_back(cell_t'(c));
    end
    free_list.shuffle();
    for (int p = 0; p < NUM_PORTS; p++) begin
      cur_pkt[p] = -1;
      ready_pct[p] = 100;
    end
    for (int n = 0; n < NUM_NODES; n++) pend_cnt[n] = 0;
    repeat (5) @(posedge clk);
    if (init_done !== 1'b0) begin
      $display("TEST FAILED: initialization done in reset");
      $finish;
    end
    rst_n <= 1;
    @(posedge clk);
    for (int wait_cycles = 0; !init_done; wait_cycles++) begin
      if (wait_cycles == 16) begin
        $display("TEST FAILED: initialization not done 16 cycles after reset");
        $finish;
      end
      @(posedge clk);
    end

    for (int cyc = 0; cyc < cycles_total; cyc++) begin
      @(negedge clk);
      if (reset_at != 0 && cyc == reset_at) mid_reset();
      drive_cycle(1);
    end
    // Drain
    pause = '0;
    for (int cyc = 0; cyc < 200000; cyc++) begin
      @(negedge clk);
      drive_cycle(0);
      if (pkts.size() == 0) break;
    end
    repeat (20) @(posedge clk);
    if (pkts.size() != 0) fail($sformatf("%0d packets never left in the drain", pkts.size()));
    if (free_list.size() != TB_CELLS) fail($sformatf("cells not all freed: %0d of %0d", free_list.size(), TB_CELLS));
    for (int n = 0; n < NUM_NODES; n++) if (pend_cnt[n] != 0) fail("pending count not zero");
    $display("packets %0d beats %0d releases %0d frees %0d in %0d cycles (beats per cycle %0.3f)",
             sent_pkts, sent_beats, rels, frees, cycles_total, real'(sent_beats) / cycles_total);
    $display("order checks %0d take checks %0d cancels with retire %0d resets %0d", n_order_checks, n_take_checks, n_cancel_started, n_resets);
    $display("beat arbiter grants checked %0d", n_grant_checks);
    if (n_grant_checks == 0) fail("no grant of the beat arbiter was checked");
    $display("cancels %0d dead beats %0d staged drops %0d aborts %0d stalls %0d", n_cancel, n_dead, n_drop, n_abort, n_stall);
    $display("MEASURED egress packets marked: %0d, with the mark in the second beat: %0d, left unmarked: %0d",
             n_marked, n_marked_second, n_unmarkable);
    if (n_marked == 0 || n_marked_second == 0 || n_unmarkable == 0)
      fail("no marked packet, none marked in its second beat, or none left unmarked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, the first %s", errors, first_error);
    $finish;
  end

  // Reset in mid-traffic, which discards every held packet
  task automatic mid_reset();
    deq_valid = 0;
    rst_n = 0;
    repeat (4) begin
      @(negedge clk);
      if (m_tvalid) fail("beat during reset");
    end
    pkts.delete();
    committed.delete();
    for (int n = 0; n < NUM_NODES; n++) begin
      node_q[n].delete();
      pend_cnt[n] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_order[p].delete();
      cur_pkt[p] = -1;
    end
    free_list.delete();
    for (int c = 0; c < TB_CELLS; c++) begin
      cell_held[c] = 0;
      free_list.push_back(cell_t'(c));
    end
    free_list.shuffle();
    n_resets++;
    rst_n = 1;
    @(negedge clk);
  endtask

  task automatic drive_cycle(bit generate_traffic);
    // Ready per port, in phases
    for (int p = 0; p < NUM_PORTS; p++) begin
      if ($urandom_range(0, 999) == 0) begin
        case ($urandom_range(0, 3))
          0: ready_pct[p] = 100;
          1: ready_pct[p] = 50;
          2: ready_pct[p] = 15;
          default: ready_pct[p] = generate_traffic ? 0 : 30;
        endcase
      end
      if (!generate_traffic && ready_pct[p] == 0) ready_pct[p] = 30;
      if (full_ready != 0) ready_pct[p] = 100;
      m_tready[p] = $urandom_range(0, 99) < ready_pct[p];
    end
    // Pause
    if (pause_on != 0 && generate_traffic) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (!pause[p][c] && $urandom_range(1, pause_on_rate) == 1) pause[p][c] = 1;
          else if (pause[p][c] && $urandom_range(1, pause_off_rate) == 1) pause[p][c] = 0;
        end
      end
    end else if (!generate_traffic) begin
      pause = '0;
    end
    rd_stall_nxt = $urandom_range(0, 99) < stall_pct;
    // Dequeue
    deq_valid = 0;
    if (generate_traffic && $urandom_range(0, 99) < deq_pct) begin
      int p = $urandom_range(0, num_ports_used - 1);
      int c = $urandom_range(0, NUM_CLASSES - 1);
      int n = p * NUM_CLASSES + c;
      int unpaused = 0;
      for (int k = 0; k < NUM_CLASSES; k++)
        if (!pause[p][k]) unpaused += pend_cnt[p * NUM_CLASSES + k];
      if (!pause[p][c] && pend_cnt[n] < PEND_PER_CLASS && unpaused < PEND_PER_PORT) begin
        int len = rand_len();
        int nc = (len + 127) / 128;
        if (free_list.size() >= nc) begin
          pkt_s pk;
          pk.id = next_id++;
          pk.deq_cycle = cycle_count;
          pk.ncells = nc;
          for (int k = 0; k < nc; k++) begin
            cell_t cn = free_list.pop_front();
            pk.cells.push_back(cn);
            cell_held[cn] = 1;
            mem_data[cn] = {32{$urandom()}};
            mem_next[cn] = cell_t'($urandom());
          end
          for (int k = 0; k + 1 < nc; k++) mem_next[pk.cells[k]] = pk.cells[k+1];
          pk.deq = '0;
          pk.deq.qid = qid_t'($urandom());
          pk.deq.port = port_t'(p);
          pk.deq.cls = class_t'(c);
          pk.deq.desc.first_cell = pk.cells[0];
          pk.deq.desc.length = len_t'(len);
          pk.deq.desc.iport = port_t'($urandom());
          pk.deq.desc.prio = prio_t'($urandom());
          pk.deq.desc.headroom = $urandom_range(0, 1);
          // Half the packets are marked, with headers often near the end of a
          // beat. An IPv4 header that the packet holds only in part is left
          // out, because the check recomputes the checksum over 20 bytes.
          pk.deq.desc.ipv6 = $urandom_range(0, 1);
          pk.deq.desc.hdr_offset = $urandom_range(0, 1) ? $urandom_range(100, 127) :
              $urandom_range(0, 127);
          pk.deq.desc.mark = $urandom_range(0, 1) && (pk.deq.desc.ipv6 ||
              !(int'(pk.deq.desc.hdr_offset) + 12 <= len && int'(pk.deq.desc.hdr_offset) + 20 > len));
          mark_packet(pk);
          pkts[pk.id] = pk;
          node_q[n].push_back(pk.id);
          port_order[p].push_back(pk.id);
          pend_cnt[n]++;
          deq = pk.deq;
          deq_valid = 1;
        end
      end
    end
  endtask

  // Cycle watchdog
  initial begin
    repeat (4000000) @(posedge clk);
    $display("TEST FAILED: cycle watchdog expired after 4000000 cycles");
    $finish;
  end

endmodule
