// Unit testbench of the class and port shaper engine
module tb_shaper
  import gtm_pkg::*;
#(
    parameter int TIME_W = 32
);

  localparam int NUM_BUCKETS = 2 * NUM_NODES + NUM_PORTS;
  // Cycles from a charge at the engine's input to its open flags, the spec's
  // 24 less the three cycles of the decision pipeline around the engine
  localparam int LAG = 21;
  localparam int CAP_LOSS = 8;
  // Cycles a bucket may stay closed once its level is back to zero
  localparam int OPEN_LATE = 24;
  // The open flag follows the engine's open cycle by two registers, and the
  // engine's counter runs with the cycle count here, so the never-early check
  // looks at the exact level two cycles back.
  localparam int OPEN_DELAY = 2;
  localparam int EDGE_DELAY = 6;
  localparam longint ONE = 64'd1 << RATE_FRAC_W;
  localparam int WATCHDOG_CYCLES = 6000000;

  // Lanes of the bucket number b: CIR 0..127, EIR 128..255, port 256..271
  localparam int LANE_CIR = 0;
  localparam int LANE_EIR = 1;
  localparam int LANE_PORT = 2;

  typedef struct {
    bit     shaped;
    longint rate;
    longint burst;
    longint level;
    longint since;
  } bucket_t;

  typedef struct {
    longint when;
    int     bytes;
  } charge_t;

  logic                  clk;
  logic                  rst_n;
  cfg_t                  cfg;
  logic                  set_valid;
  shaper_cfg_t           set;
  logic                  set_ready;
  logic                  charge_valid;
  node_t                 charge_node;
  len_t                  charge_len;
  logic                  charge_committed;
  logic                  win_valid;
  win_req_t              win_req;
  logic                  win_ready;
  win_rsp_t              win_rsp;
  logic [NUM_NODES-1:0]  cir_ok;
  logic [NUM_NODES-1:0]  eir_ok;
  logic [NUM_PORTS-1:0]  port_ok;
  logic                  queue_set_valid;
  queue_shape_t          queue_set;
  logic                  queue_set_ready;
  logic [TIME_W-1:0]     shaper_time;

  gtm_shaper #(
      .TIME_W(TIME_W)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_set_valid       (set_valid),
      .i_set             (set),
      .o_set_ready       (set_ready),
      .o_queue_set_valid (queue_set_valid),
      .o_queue_set       (queue_set),
      .i_queue_set_ready (queue_set_ready),
      .o_time            (shaper_time),
      .i_charge_valid    (charge_valid),
      .i_charge_node     (charge_node),
      .i_charge_len      (charge_len),
      .i_charge_committed(charge_committed),
      .i_win_valid       (win_valid),
      .i_win_req         (win_req),
      .o_win_ready       (win_ready),
      .o_win_rsp         (win_rsp),
      .o_cir_ok          (cir_ok),
      .o_eir_ok          (eir_ok),
      .o_port_ok         (port_ok)
  );

  // Two models per bucket, both exact: one takes every charge at its cycle,
  // the other only charges at least LAG cycles old, still at their own cycle.
  bucket_t model_all[NUM_BUCKETS];
  bucket_t model_old[NUM_BUCKETS];
  charge_t young[NUM_BUCKETS][$];
  longint  hold_until[NUM_BUCKETS];
  longint  last_charge[NUM_BUCKETS];
  int      past_closing[NUM_BUCKETS];
  int      late_run[NUM_BUCKETS];
  int      most_late_run;
  int      most_late_bucket;
  int      most_past_closing;
  longint  closing_charges;
  longint  cycle;
  int      errors;
  int      checks;
  longint  worst_debt;
  longint  opens;
  bit      traffic_on;
  int      charge_percent;
  int      reads_done;
  int      rounds;
  bit      direct_valid;
  int      direct_node;
  int      direct_len;
  longint  direct_cycle;
  int      edges_checked;
  int      recips_checked;
  longint  longest_wait;
  int      focus_node;
  int      young_at_set;
  int      settings_in_flight;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic longint level_at(bucket_t bucket, longint when);
    longint elapsed;
    longint level;
    elapsed = when - bucket.since;
    // Past this the bucket is full whatever its rate
    if (elapsed > 64'd1 << 34) begin
      return bucket.burst * ONE;
    end
    level = bucket.level + bucket.rate * elapsed;
    return level > bucket.burst * ONE ? bucket.burst * ONE : level;
  endfunction

  function automatic void model_charge(ref bucket_t bucket, input longint when, input int bytes);
    bucket.level = level_at(bucket, when) - longint'(bytes) * ONE;
    bucket.since = when;
  endfunction

  // A charge made while the exact level is below zero passes a closed
  // bucket. Only the charge of the decision right after the closing one may.
  function automatic void count_past_closing(int b);
    if (level_at(model_all[b], cycle) < 0) begin
      past_closing[b]++;
      closing_charges++;
      if (past_closing[b] > most_past_closing) most_past_closing = past_closing[b];
      if (past_closing[b] > 1) begin
        $display("ERROR cycle %0d: bucket %0d charged %0d times past the charge that closed it", cycle,
                 b, past_closing[b]);
        errors++;
      end
    end else begin
      past_closing[b] = 0;
    late_run[b] = 0;
    end
  endfunction

  function automatic void model_set(int b, bit shaped, longint rate, longint burst, longint when);
    model_all[b] = '{shaped: shaped, rate: rate, burst: burst, level: burst * ONE, since: when};
    model_old[b] = model_all[b];
    young[b].delete();
    past_closing[b] = 0;
    late_run[b] = 0;
    hold_until[b] = when + 2 * LAG;
    last_charge[b] = when;
  endfunction

  function automatic int lane_of(int b);
    return b < NUM_NODES ? LANE_CIR : b < 2 * NUM_NODES ? LANE_EIR : LANE_PORT;
  endfunction

  function automatic bit dut_open(int b);
    unique case (lane_of(b))
      LANE_CIR: return cir_ok[b];
      LANE_EIR: return eir_ok[b-NUM_NODES];
      default:  return port_ok[b-2*NUM_NODES];
    endcase
  endfunction

  function automatic longint floor_bytes(longint level);
    return level >= 0 ? level / ONE : -((-level + ONE - 1) / ONE);
  endfunction

  // Stop at the first error, so a faulty engine fails in a short run
  always @(posedge clk) begin
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors, stopped at cycle %0d", errors, cycle);
      $finish;
    end
  end

  // Checks of every bucket in every cycle
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        // Unshaped buckets are looked at every 64th cycle only, for speed
        if (!model_all[b].shaped && young[b].size() == 0 && cycle % 64 != 0) continue;
        // Charges old enough that the engine must have taken them
        while (young[b].size() != 0 && young[b][0].when <= cycle - LAG) begin
          model_charge(model_old[b], young[b][0].when, young[b][0].bytes);
          void'(young[b].pop_front());
        end
        if (!model_all[b].shaped) begin
          if (cycle >= hold_until[b] && dut_open(b) != (lane_of(b) != LANE_CIR)) begin
            $display("ERROR cycle %0d: unshaped bucket %0d open flag %0b", cycle, b, dut_open(b));
            errors++;
          end
          continue;
        end
        if (-level_at(model_all[b], cycle) > worst_debt) begin
          worst_debt = -level_at(model_all[b], cycle);
        end
        if (cycle < hold_until[b]) begin
          continue;
        end
        checks++;
        // Cycles closed at a level of zero or more, which the margin adds
        // to the opening while it ignores the refill since its newest result
        if (!dut_open(b) && level_at(model_all[b], cycle) >= 0) begin
          late_run[b]++;
          if (late_run[b] > most_late_run) begin
            most_late_run = late_run[b];
            most_late_bucket = b;
          end
          if (late_run[b] == OPEN_LATE + 1) begin
            $display("ERROR cycle %0d: bucket %0d closed for %0d cycles at a level of zero or more",
                     cycle, b, late_run[b]);
            errors++;
          end
        end else begin
          late_run[b] = 0;
        end
        // Never open while charges it must have seen leave it negative
        if (dut_open(b) && level_at(model_old[b], cycle - OPEN_DELAY) < 0) begin
          $display("ERROR cycle %0d: bucket %0d open at level %0d/2^24 (seen charges)", cycle, b,
                   level_at(model_old[b], cycle - OPEN_DELAY));
          errors++;
        end
        // Open again soon after the level is back to zero. A charge taken
        // late at a full bucket loses a few cycles of refill, so the level
        // may lag the exact one by CAP_LOSS cycles of the rate.
        if (!dut_open(b) && cycle - last_charge[b] > LAG
            && level_at(model_all[b], cycle - LAG) >= CAP_LOSS * model_all[b].rate) begin
          $display("ERROR cycle %0d: bucket %0d closed, its level %0d/2^24 %0d cycles ago", cycle, b,
                   level_at(model_all[b], cycle - LAG), LAG);
          errors++;
        end
      end
    end
  end

  // Queue settings: every field handed on, the reciprocal ceil(2^43 / rate)
  // exact, and the command completed only when the queue shaper takes the
  // record. The cycle counter advances by one every cycle.
  int                queue_ready_percent;
  bit                queue_done;
  logic [TIME_W-1:0] time_seen;

  always @(negedge clk) begin
    queue_set_ready = $urandom_range(0, 99) < queue_ready_percent;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (cycle > 2 && shaper_time != TIME_W'(time_seen + 1'b1)) begin
        $display("ERROR cycle %0d: counter %0d after %0d", cycle, shaper_time, time_seen);
        errors++;
      end
      if (set_ready && set.target == SHAPE_QUEUE) begin
        longint recip;
        recip = ((64'd1 << 43) + longint'(set.rate) - 1) / longint'(set.rate);
        if (!queue_set_valid || !queue_set_ready || queue_set.qid != set.index
            || queue_set.shaped != set.shaped || queue_set.rate != set.rate
            || queue_set.burst != set.burst || (set.shaped && longint'(queue_set.recip) != recip)) begin
          $display("ERROR cycle %0d: queue setting done with record %0b/%0b queue %0d shaped %0b rate %0d burst %0d recip %0d, expected %0d %0b %0d %0d %0d",
                   cycle, queue_set_valid, queue_set_ready, queue_set.qid, queue_set.shaped,
                   queue_set.rate, queue_set.burst, queue_set.recip, set.index, set.shaped,
                   set.rate, set.burst, recip);
          errors++;
        end
        queue_done = 1'b1;
        recips_checked++;
      end else if (queue_set_valid && (!set_valid || set.target != SHAPE_QUEUE)) begin
        $display("ERROR cycle %0d: queue record offered with no queue setting", cycle);
        errors++;
      end
    end
    time_seen = shaper_time;
  end

  // Drivers
  task automatic set_bucket(int b, bit shaped, longint rate, longint burst);
    set_valid <= 1'b1;
    set.target <= lane_of(b) == LANE_CIR ? SHAPE_CIR : lane_of(b) == LANE_EIR ? SHAPE_EIR : SHAPE_PORT;
    set.index <= qid_t'(lane_of(b) == LANE_CIR ? b : lane_of(b) == LANE_EIR ? b - NUM_NODES
        : b - 2 * NUM_NODES);
    set.shaped <= shaped;
    set.rate <= RATE_W'(rate);
    set.burst <= BURST_W'(burst);
    @(posedge clk);
    while (!set_ready) @(posedge clk);
    set_valid <= 1'b0;
    young_at_set = young[b].size();
    model_set(b, shaped, rate, burst, cycle);
    @(posedge clk);
  endtask

  task automatic window(bit write, int addr, output logic [31:0] data, output bit error);
    int waited;
    win_valid <= 1'b1;
    win_req <= '{write: write, addr: REG_ADDR_W'(addr), wdata: 32'h5A5A_0000 | addr};
    @(posedge clk);
    win_valid <= 1'b0;
    waited = 0;
    while (!win_ready) begin
      @(posedge clk);
      waited++;
      if (waited > 40) begin
        $display("ERROR window access 0x%04x: no answer in 40 cycles", addr);
        errors++;
        break;
      end
    end
    data  = win_rsp.rdata;
    error = win_rsp.error;
    @(posedge clk);
  endtask

  function automatic int level_addr(int b);
    unique case (lane_of(b))
      LANE_CIR: return 'h1400 + 4 * b;
      LANE_EIR: return 'h1A00 + 4 * (b - NUM_NODES);
      default:  return 'h1C80 + 4 * (b - 2 * NUM_NODES);
    endcase
  endfunction

  function automatic int rate_addr(int b);
    unique case (lane_of(b))
      LANE_CIR: return 'h1000 + 4 * b;
      LANE_EIR: return 'h1600 + 4 * (b - NUM_NODES);
      default:  return 'h1C00 + 4 * (b - 2 * NUM_NODES);
    endcase
  endfunction

  // A level read of a bucket with no charge for LAG cycles: the value lies
  // between the exact level at the start and at the end of the access, less
  // the refill that a charge taken late at a full bucket may lose.
  task automatic check_level(int b);
    logic [31:0] data;
    bit error;
    longint low;
    longint high;
    longint slack;
    low = floor_bytes(level_at(model_all[b], cycle));
    window(1'b0, level_addr(b), data, error);
    high = floor_bytes(level_at(model_all[b], cycle));
    slack = model_all[b].shaped ? (model_all[b].rate * LAG + ONE - 1) / ONE + 1 : 0;
    if (!model_all[b].shaped) begin
      low = 0;
      high = 0;
    end
    if (error || longint'($signed(data)) < low - slack || longint'($signed(data)) > high) begin
      $display("ERROR level of bucket %0d read %0d (error %0b), expected %0d to %0d", b,
               $signed(data), error, low - slack, high);
      errors++;
    end
    reads_done++;
  endtask

  // Random charges from nodes the pick could serve. The pick reads the flags
  // of the cycle before the charge, as the decision pipeline does, so a charge
  // that closes a bucket is followed by at most one more. No charge is made at
  // the edge where a setting is seen complete, because the model starts the
  // new bucket at that edge and the two blocks run there in no fixed order.
  int  active_nodes[$];
  int  quiet_node;

  function automatic int random_length();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick < 4) return 64;
    if (pick < 6) return $urandom_range(1, 1518);
    if (pick < 8) return 1518;
    return $urandom_range(1519, MTU_BYTES);
  endfunction

  always @(posedge clk) begin
    charge_valid <= 1'b0;
    if (direct_valid) begin
      charge_valid <= 1'b1;
      charge_node <= node_t'(direct_node);
      charge_len <= len_t'(direct_len);
      charge_committed <= 1'b0;
      direct_cycle = cycle;
      direct_valid = 1'b0;
      begin
        int b;
        int bytes;
        b = 2 * NUM_NODES + direct_node / NUM_CLASSES;
        bytes = direct_len + int'($signed(cfg.port[direct_node/NUM_CLASSES].overhead));
        if (bytes < 0) bytes = 0;
        model_charge(model_all[b], cycle, bytes);
        young[b].push_back('{when: cycle, bytes: bytes});
        last_charge[b] = cycle;
      end
    end else if (rst_n && traffic_on && active_nodes.size() != 0 && !(set_valid && set_ready)
        && $urandom_range(0, 99) < charge_percent) begin
      int node;
      int port;
      node = focus_node >= 0 ? focus_node : active_nodes[$urandom_range(0, active_nodes.size() - 1)];
      port = node / NUM_CLASSES;
      if (node != quiet_node && eir_ok[node] && port_ok[port]) begin
        int length;
        int bytes;
        length = random_length();
        bytes = length + int'($signed(cfg.port[port].overhead));
        if (bytes < 0) bytes = 0;
        charge_valid <= 1'b1;
        charge_node <= node_t'(node);
        charge_len <= len_t'(length);
        charge_committed <= cir_ok[node];
        // The model takes the charge a few cycles before the engine can
        if (model_all[node].shaped && cir_ok[node]) begin
          count_past_closing(node);
          model_charge(model_all[node], cycle, bytes);
          last_charge[node] = cycle;
          young[node].push_back('{when: cycle, bytes: bytes});
        end
        if (model_all[NUM_NODES+node].shaped) begin
          count_past_closing(NUM_NODES + node);
          model_charge(model_all[NUM_NODES+node], cycle, bytes);
          last_charge[NUM_NODES+node] = cycle;
          young[NUM_NODES+node].push_back('{when: cycle, bytes: bytes});
        end
        if (model_all[2*NUM_NODES+port].shaped) begin
          count_past_closing(2 * NUM_NODES + port);
          model_charge(model_all[2*NUM_NODES+port], cycle, bytes);
          last_charge[2*NUM_NODES+port] = cycle;
          young[2*NUM_NODES+port].push_back('{when: cycle, bytes: bytes});
        end
      end
    end
  end

  function automatic longint random_rate();
    longint rates[8] = '{4934, 49345, 493448, 4934475, 49344753, 123361882, 246723765, 493447529};
    if ($urandom_range(0, 3) == 0) begin
      return longint'($urandom_range(SHAPER_RATE_MIN, 2 ** RATE_W - 1));
    end
    return rates[$urandom_range(0, 7)];
  endfunction

  task automatic idle(longint cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Phases
  initial begin
    logic [31:0] data;
    bit error;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 20;
    if (!$value$plusargs("longest_wait=%d", longest_wait)) longest_wait = 2000000;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    worst_debt = 0;
    most_past_closing = 0;
    most_late_run = 0;
    most_late_bucket = -1;
    closing_charges = 0;
    reads_done = 0;
    traffic_on = 1'b0;
    charge_percent = 0;
    direct_valid = 1'b0;
    edges_checked = 0;
    settings_in_flight = 0;
    recips_checked = 0;
    queue_ready_percent = 100;
    quiet_node = -1;
    focus_node = -1;
    cycle = 0;
    rst_n = 1'b0;
    cfg = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      cfg.port[port].overhead = $urandom_range(0, 3) == 0 ? 8'($signed(-$urandom_range(0, 100)))
          : 8'd20;
    end
    set_valid = 1'b0;
    set = '0;
    charge_valid = 1'b0;
    charge_node = '0;
    charge_len = '0;
    charge_committed = 1'b0;
    win_valid = 1'b0;
    win_req = '0;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      model_set(b, 1'b0, 0, 0, 0);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Queue settings at random ready of the queue shaper. The first rates
    // are the extremes and the divisors of 2^43 - 1, the only rates whose
    // rounded-up reciprocal a dividend short by one would change.
    queue_ready_percent = 50;
    for (int trial = 0; trial < 300; trial++) begin
      longint rate;
      longint edge_rates[6] = '{SHAPER_RATE_MIN, 2 ** RATE_W - 1, 9719, 2099863, 4188889, 905040953};
      rate = trial < 6 ? edge_rates[trial] : random_rate();
      @(negedge clk);
      queue_done = 1'b0;
      set_valid = 1'b1;
      set = '{
          target: SHAPE_QUEUE,
          index: qid_t'($urandom_range(0, MAX_QUEUES - 1)),
          shaped: $urandom_range(0, 7) != 0,
          rate: RATE_W'(rate),
          burst: BURST_W'($urandom_range(1, 2 ** BURST_W - 1))
      };
      while (!queue_done) @(negedge clk);
      set_valid = 1'b0;
    end
    queue_ready_percent = 100;
    @(negedge clk);
    $display("MEASURED shaper queue settings: %0d reciprocals checked", recips_checked);

    // Window: unshaped buckets read zero, writes and holes are errors
    window(1'b0, 'h1000, data, error);
    if (error || data != 0) begin
      $display("ERROR unshaped CIR rate read 0x%08x error %0b", data, error);
      errors++;
    end
    begin
      int bad[5];
      bad = '{'h1E00, 'h1CC0, 'h1D00, 'h1F00, 'h1D3C};
      for (int i = 0; i < 5; i++) begin
        window(1'b0, bad[i], data, error);
        if (!error || data != 0) begin
          $display("ERROR read of unlisted 0x%04x: error %0b data 0x%08x", bad[i], error, data);
          errors++;
        end
      end
      window(1'b1, 'h1C00, data, error);
      if (!error) begin
        $display("ERROR write to the shaper window completed without error");
        errors++;
      end
    end

    // Shape a few buckets of every lane, mostly on a few ports
    for (int i = 0; i < 24; i++) begin
      int port;
      int node;
      port = $urandom_range(0, 3);
      node = port * NUM_CLASSES + $urandom_range(0, NUM_CLASSES - 1);
      // Searched by hand, because the simulator loops on inside over a queue
      begin
        bit known;
        known = 1'b0;
        foreach (active_nodes[k]) begin
          if (active_nodes[k] == node) known = 1'b1;
        end
        if (!known) active_nodes.push_back(node);
      end
      if ($urandom_range(0, 1) == 0) begin
        set_bucket(node, 1'b1, random_rate(), $urandom_range(1, 20000));
      end
      if ($urandom_range(0, 1) == 0) begin
        set_bucket(NUM_NODES + node, 1'b1, random_rate(), $urandom_range(1, 20000));
      end
    end
    for (int port = 0; port < 4; port++) begin
      if ($urandom_range(0, 1) == 0) begin
        set_bucket(2 * NUM_NODES + port, 1'b1, random_rate(), $urandom_range(1, 20000));
      end
    end

    // Read back the settings and the full levels
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      if (model_all[b].shaped) begin
        window(1'b0, rate_addr(b), data, error);
        if (error || data != (32'h8000_0000 | 32'(model_all[b].rate))) begin
          $display("ERROR rate of bucket %0d read 0x%08x", b, data);
          errors++;
        end
        window(1'b0, rate_addr(b) + 'h200 * (lane_of(b) == LANE_PORT ? 0 : 1)
                 + (lane_of(b) == LANE_PORT ? 'h40 : 0), data, error);
        if (error || data != 32'(model_all[b].burst)) begin
          $display("ERROR burst of bucket %0d read 0x%08x", b, data);
          errors++;
        end
        check_level(b);
      end
    end

    // Random traffic with quiet spells and level reads
    for (int round = 0; round < rounds; round++) begin
      charge_percent = $urandom_range(10, 100);
      traffic_on = 1'b1;
      idle($urandom_range(1000, 8000));
      // Hold one node quiet and read its buckets
      quiet_node = active_nodes[$urandom_range(0, active_nodes.size() - 1)];
      idle(LAG + 4);
      check_level(quiet_node);
      check_level(NUM_NODES + quiet_node);
      quiet_node = -1;
      if (round % 8 == 7) begin
        // Change one bucket during traffic, its node held quiet around the
        // setting. Settings that meet charges in flight come further down.
        int b;
        b = active_nodes[$urandom_range(0, active_nodes.size() - 1)];
        quiet_node = b;
        if ($urandom_range(0, 1) == 0) b += NUM_NODES;
        idle(8);
        set_bucket(b, $urandom_range(0, 3) != 0, random_rate(), $urandom_range(1, 20000));
        idle(8);
        quiet_node = -1;
      end
      if (round % 5 == 4) begin
        traffic_on = 1'b0;
        // At a narrow counter width the idle wraps the counter at least once
        idle((64'd1 << (TIME_W > 20 ? 16 : TIME_W)) + $urandom_range(0, 1 << 15));
        // A long idle: every shaped bucket is full and open
        for (int b = 0; b < NUM_BUCKETS; b++) begin
          if (model_all[b].shaped && level_at(model_all[b], cycle) == model_all[b].burst * ONE) begin
            window(1'b0, level_addr(b), data, error);
            if (error || longint'($signed(data)) != model_all[b].burst) begin
              $display("ERROR bucket %0d after a long idle reads %0d, burst %0d", b, $signed(data),
                       model_all[b].burst);
              errors++;
            end
            reads_done++;
          end
        end
      end
    end
    traffic_on = 1'b0;
    idle(200);

    // Settings that meet charges of their own bucket in flight. A decision
    // before the completion is charged to the old bucket or not at all, and
    // the setting fills the bucket, so the model starts the new bucket full at
    // the completion and drops the charges it had not taken. Only one node of
    // ports 4 to 7 is charged, so that the lane holds passes of the set bucket
    // alone, and its first setting has a burst that stays open throughout.
    for (int trial = 0; trial < 36; trial++) begin
      int node;
      int b;
      node = (4 + trial % 4) * NUM_CLASSES + $urandom_range(0, NUM_CLASSES - 1);
      b = trial % 3 == 0 ? node : trial % 3 == 1 ? NUM_NODES + node
          : 2 * NUM_NODES + node / NUM_CLASSES;
      set_bucket(b, 1'b1, random_rate(), $urandom_range(1000000, 4000000));
      focus_node = node;
      charge_percent = $urandom_range(30, 100);
      traffic_on = 1'b1;
      idle($urandom_range(1, 60));
      set_bucket(b, $urandom_range(0, 3) != 0, random_rate(), $urandom_range(1, 200000));
      if (young_at_set != 0) settings_in_flight++;
      idle($urandom_range(20, 300));
      traffic_on = 1'b0;
      idle(LAG + 4);
      check_level(b);
      set_bucket(b, 1'b0, 0, 0);
    end
    focus_node = -1;
    $display("MEASURED shaper settings with charges of their own bucket in flight: %0d of 36",
             settings_in_flight);

    // Exact open cycle: one charge to a full port bucket on an idle engine.
    // The charge is registered at the engine's input, marks its bucket in the
    // next cycle and is taken by a pass that starts in the one after, so the
    // pass's cycle is four after the drive. The flag is seen two cycles after
    // the open cycle. So the flag must rise exactly 6 + wait cycles after the
    // drive, where the wait is the debt times the reciprocal ceil(2^43 / rate),
    // shifted down by 43 and rounded up. That is ceil(debt / rate), or one more
    // where the exact quotient lies just below a whole number. Waits shorter
    // than the pipeline open late by design and are left out.
    for (int trial = 0; trial < 24; trial++) begin
      int port;
      longint rate;
      longint burst;
      longint debt;
      longint wait_cycles;
      longint rise;
      port = 8 + trial % 8;
      rate = trial < 8 ? random_rate() : longint'($urandom_range(SHAPER_RATE_MIN, 2 ** RATE_W - 1));
      burst = $urandom_range(1, 100);
      set_bucket(2 * NUM_NODES + port, 1'b1, rate, burst);
      idle(4 * LAG);
      direct_node = port * NUM_CLASSES;
      direct_len = $urandom_range(200, MTU_BYTES);
      // Away from the clock edge, so the driver takes it at the next one
      @(negedge clk);
      direct_valid = 1'b1;
      @(posedge clk);
      while (direct_valid) @(posedge clk);
      debt = (longint'(direct_len + int'($signed(cfg.port[port].overhead))) - burst) * ONE;
      begin
        longint recip;
        longint exact;
        logic [95:0] product;
        recip = ((64'd1 << 43) + rate - 1) / rate;
        product = 96'(debt) * 96'(recip);
        wait_cycles = longint'((product + (96'd1 << 43) - 1) >> 43);
        exact = (debt + rate - 1) / rate;
        if (wait_cycles < exact || wait_cycles > exact + 1) begin
          $display("ERROR testbench: wait %0d for debt %0d at rate %0d, exact %0d", wait_cycles,
                   debt, rate, exact);
          errors++;
        end
      end
      if (wait_cycles > longest_wait) begin
        // Too slow to wait for here: only the closing is checked
        idle(4 * LAG);
        if (port_ok[port]) begin
          $display("ERROR port bucket %0d open right after a charge of %0d bytes", port, debt / ONE);
          errors++;
        end
      end else if (wait_cycles >= 2 * LAG) begin
        rise = -1;
        while (rise < 0 && cycle < direct_cycle + wait_cycles + 4 * LAG) begin
          @(posedge clk);
          if (port_ok[port] && cycle > direct_cycle + LAG) rise = cycle;
        end
        if (rise - direct_cycle != EDGE_DELAY + wait_cycles) begin
          $display("ERROR port bucket %0d rate %0d debt %0d/2^24 opened %0d cycles after the drive, expected %0d",
                   port, rate, debt, rise - direct_cycle, EDGE_DELAY + wait_cycles);
          errors++;
        end
        edges_checked++;
      end
      set_bucket(2 * NUM_NODES + port, 1'b0, 0, 0);
    end
    $display("MEASURED shaper exact open cycle: %0d single charges checked", edges_checked);

    $display("MEASURED shaper open-flag checks: %0d", checks);
    $display("MEASURED shaper charges past a closing charge: at most %0d in a row, %0d in all (bound 1)",
             most_past_closing, closing_charges);
    $display("MEASURED shaper longest closing at a level of zero or more: %0d cycles (bucket %0d, bound %0d)",
             most_late_run, most_late_bucket, OPEN_LATE);
    $display("MEASURED shaper largest debt: %0d bytes", worst_debt / ONE);
    $display("MEASURED shaper level reads: %0d", reads_done);
    $display("MEASURED shaper cycles: %0d of the watchdog's %0d", cycle, watchdog_cycles);
    if (errors == 0 && checks > 100000 && reads_done > 2 * rounds + 10 && edges_checked > 10
        && closing_charges > 0 && settings_in_flight >= 18
        && recips_checked == 300) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors, %0d checks, %0d reads", errors, checks, reads_done);
    end
    $finish;
  end

  // A run can set a tighter watchdog, so that a faulty engine that stalls a
  // phase ends on cycles rather than on the wall clock
  longint watchdog_cycles;

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = WATCHDOG_CYCLES;
    repeat (watchdog_cycles) @(posedge clk);
    $display("ERROR watchdog: %0d cycles without finishing", watchdog_cycles);
    $display("TEST FAILED");
    $finish;
  end

endmodule
