// Admission unit testbench with its own model of the admission rules
module tb_admission
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 512,
    parameter int NUM_CELLS  = 2048
);

  // Limits are drawn for a 2,048-cell buffer and scaled to the one built
  localparam int SCALE = NUM_CELLS >= 2048 ? NUM_CELLS / 2048 : 1;
  localparam int WATCHDOG_CYCLES = 150000 * (SCALE + 1);
  localparam int PHASE_CYCLES = 3000 + 750 * (SCALE - 1);
  localparam int NUM_PHASES = 40;
  localparam int HISTORY = 8;
  localparam int MAX_ERRORS = 10;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Unit under test
  cfg_t         cfg;
  logic         req_valid;
  adm_req_t     req;
  logic         req_ready;
  logic         verdict_valid;
  adm_verdict_t verdict;
  logic         rel_egr_valid;
  rel_t         rel_egr;
  logic         rel_aux_valid;
  rel_t         rel_aux;
  logic         rel_aux_ready;
  logic         qcfg_valid;
  qcfg_t        qcfg;
  logic         qcfg_ready;
  logic         occ_adm_valid;
  occ_adm_t     occ_adm;
  logic         occ_rel_valid;
  occ_rel_t     occ_rel;
  logic         init_done;
  cell_cnt_t [NUM_PORTS*NUM_CLASSES-1:0] pg_desc;

  gtm_admission #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_CELLS (NUM_CELLS),
      .WRED_EN   (1'b0)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_req_valid    (req_valid),
      .i_req          (req),
      .o_req_ready    (req_ready),
      .o_verdict_valid(verdict_valid),
      .o_verdict      (verdict),
      .i_rel_egr_valid(rel_egr_valid),
      .i_rel_egr      (rel_egr),
      .i_rel_aux_valid(rel_aux_valid),
      .i_rel_aux      (rel_aux),
      .o_rel_aux_ready(rel_aux_ready),
      .i_qcfg_valid   (qcfg_valid),
      .i_qcfg         (qcfg),
      .o_qcfg_ready   (qcfg_ready),
      .o_occ_adm_valid(occ_adm_valid),
      .o_occ_adm      (occ_adm),
      .o_occ_rel_valid(occ_rel_valid),
      .o_occ_rel      (occ_rel),
      .o_pg_desc      (pg_desc),
      .o_init_done    (init_done)
  );

  // Model state, kept from the event stream alone
  longint queue_cells[NUM_QUEUES];
  longint share_cells[NUM_PORTS][NUM_CLASSES];
  longint head_cells[NUM_PORTS][NUM_CLASSES];
  longint pool_cells[NUM_POOLS];
  longint descs;
  bit queue_live[NUM_QUEUES];
  int queue_profile[NUM_QUEUES];

  // Packets held, and traffic in flight
  typedef struct {
    qid_t  qid;
    port_t iport;
    prio_t prio;
    int    cells;
    bit    headroom;
    bit    queue_held;
    bit    shared_held;
  } held_t;

  typedef struct {
    qcfg_t  setting;
    longint cycle;
  } qcfg_event_t;

  held_t held[$];
  adm_req_t req_sent[$];
  rel_t rel_sent[$];
  qcfg_event_t qcfg_sent[$];
  qcfg_t qcfg_queue[$];
  cfg_t cfg_history[HISTORY];

  // Knobs of the running phase
  int req_percent;
  int egr_percent;
  int aux_percent;
  int split_percent;
  int tweak_per_mille;
  int qcfg_per_mille;
  int out_of_range_per_mille;
  bit few_queues;
  bit traffic_on;
  bit aux_taken;
  bit qcfg_taken;
  qid_t queue_set[4];
  port_t port_set[2];

  // Results
  longint cycle;
  int errors;
  int code_count[16];
  int headroom_admits;
  longint b2b_cycles;
  longint b2b_decisions;
  longint meet_same_queue[4];
  longint meet_same_pair[4];
  longint last_rel_cycle_of_queue[NUM_QUEUES];
  longint last_rel_cycle_of_pair[NUM_PORTS][NUM_CLASSES];
  longint init_cycles;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // Model: counts
  function automatic longint model_total();
    longint total = 0;
    for (int pool = 0; pool < NUM_POOLS; pool++) total += pool_cells[pool];
    foreach (head_cells[port, prio]) total += head_cells[port][prio];
    return total;
  endfunction

  function automatic bit model_pool_lossless(cfg_t setting, int pool);
    for (int prio = 0; prio < NUM_CLASSES; prio++) begin
      if (setting.prio[prio].lossless && int'(setting.prio[prio].pool) == pool) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic longint model_reserve(cfg_t setting);
    longint reserve = 0;
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      if (model_pool_lossless(setting, pool)) begin
        reserve += longint'(setting.pool_size[pool]) - pool_cells[pool];
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int prio = 0; prio < NUM_CLASSES; prio++) begin
        if (setting.prio[prio].lossless) begin
          reserve += longint'(setting.prio[prio].headroom) - head_cells[port][prio];
        end
      end
    end
    return reserve;
  endfunction

  // Model: the decision rules in their order
  function automatic adm_verdict_t model_decide(adm_req_t request, cfg_t setting);
    adm_verdict_t result;
    int queue = int'(request.qid);
    int port = int'(request.iport);
    int prio = int'(request.prio);
    int pool = int'(setting.prio[prio].pool);
    longint cells = longint'(request.cells);
    longint pool_size = longint'(setting.pool_size[pool]);
    longint free_cells;
    longint threshold;
    int code;

    result.code = ADM_ADMIT;
    result.headroom = 1'b0;

    if (queue >= NUM_QUEUES || !queue_live[queue]) begin
      result.code = ADM_DROP_DISABLED;
      return result;
    end
    if (model_total() + cells > NUM_CELLS) begin
      result.code = ADM_DROP_BUFFER;
      return result;
    end

    if (setting.prio[prio].lossless) begin
      if (descs + 1 > NUM_CELLS) begin
        result.code = ADM_DROP_DESC;
      end else if (share_cells[port][prio] + cells <= longint'(setting.prio[prio].xoff) &&
                   pool_cells[pool] + cells <= pool_size) begin
        result.code = ADM_ADMIT;
      end else if (head_cells[port][prio] + cells <= longint'(setting.prio[prio].headroom)) begin
        result.code = ADM_ADMIT;
        result.headroom = 1'b1;
      end else begin
        result.code = ADM_DROP_HEADROOM;
      end
      return result;
    end

    if (pool_cells[pool] + cells > pool_size) begin
      result.code = ADM_DROP_POOL;
      return result;
    end
    code = int'(setting.alpha[queue_profile[queue]]);
    free_cells = pool_size - pool_cells[pool];
    threshold = code >= 6 ? free_cells << (code - 6) : free_cells >> (6 - code);
    if (queue_cells[queue] + cells > threshold) begin
      result.code = ADM_DROP_QUEUE;
    end else if (share_cells[port][prio] + cells > longint'(setting.prio[prio].pg_limit)) begin
      result.code = ADM_DROP_PG;
    end else if (NUM_CELLS - descs <= model_reserve(setting)) begin
      result.code = ADM_DROP_DESC;
    end
    return result;
  endfunction

  function automatic void model_admit(adm_req_t request, adm_verdict_t result, cfg_t setting);
    int port = int'(request.iport);
    int prio = int'(request.prio);
    held_t packet;
    queue_cells[request.qid] += request.cells;
    descs += 1;
    if (result.headroom) begin
      head_cells[port][prio] += request.cells;
    end else begin
      share_cells[port][prio] += request.cells;
      pool_cells[setting.prio[prio].pool] += request.cells;
    end
    packet.qid = request.qid;
    packet.iport = request.iport;
    packet.prio = request.prio;
    packet.cells = int'(request.cells);
    packet.headroom = result.headroom;
    packet.queue_held = 1'b1;
    packet.shared_held = 1'b1;
    held.push_back(packet);
  endfunction

  function automatic void model_release(rel_t release_event, cfg_t setting);
    int port = int'(release_event.iport);
    int prio = int'(release_event.prio);
    int pool = int'(setting.prio[prio].pool);
    if (release_event.rel_queue) begin
      queue_cells[release_event.qid] -= release_event.cells;
      descs -= 1;
      if (queue_cells[release_event.qid] < 0 || descs < 0)
        fail("queue or descriptor count below zero");
    end
    if (release_event.rel_shared) begin
      if (release_event.headroom) begin
        head_cells[port][prio] -= release_event.cells;
        if (head_cells[port][prio] < 0) fail("headroom count below zero");
      end else begin
        share_cells[port][prio] -= release_event.cells;
        pool_cells[pool] -= release_event.cells;
        if (share_cells[port][prio] < 0 || pool_cells[pool] < 0)
          fail($sformatf("shared count below zero %p", release_event));
      end
    end
  endfunction

  function automatic bit model_empty();
    if (descs != 0 || model_total() != 0) return 1'b0;
    foreach (share_cells[port, prio]) if (share_cells[port][prio] != 0) return 1'b0;
    foreach (queue_cells[queue]) if (queue_cells[queue] != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Event checks, decision first and then the release. A decision reported in
  // cycle t uses the settings driven in cycle t-2 (an APB write shows on the
  // settings one cycle after its access phase and counts from the third) and
  // the queue settings taken up to cycle t-3. A release reported in cycle t was
  // applied with the settings of cycle t-1.
  task automatic check_events();
    cfg_t setting;
    setting = cfg_history[(cycle-2)%HISTORY];

    while (qcfg_sent.size() > 0 && qcfg_sent[0].cycle <= cycle - 3) begin
      qcfg_t setting_write;
      setting_write = qcfg_sent.pop_front().setting;
      queue_live[setting_write.qid] = setting_write.enable;
      queue_profile[setting_write.qid] = int'(setting_write.profile);
    end

    if (verdict_valid !== occ_adm_valid) fail("verdict and admission event differ in valid");

    if (occ_adm_valid) begin
      adm_req_t expected_req;
      adm_verdict_t expected;
      if (req_sent.size() == 0) begin
        fail("decision without a request");
      end else begin
        expected_req = req_sent.pop_front();
        if (occ_adm.req !== expected_req) begin
          fail($sformatf("event request %p, expected %p", occ_adm.req, expected_req));
        end
      end
      if (verdict !== occ_adm.verdict) fail("verdict differs from the admission event");
      expected = model_decide(occ_adm.req, setting);
      if (occ_adm.verdict !== expected) begin
        fail($sformatf(
             "queue %0d port %0d prio %0d cells %0d: verdict %s/%0d, model %s/%0d",
             occ_adm.req.qid,
             occ_adm.req.iport,
             occ_adm.req.prio,
             occ_adm.req.cells,
             occ_adm.verdict.code.name(),
             occ_adm.verdict.headroom,
             expected.code.name(),
             expected.headroom
             ));
      end
      code_count[expected.code]++;
      if (expected.headroom) headroom_admits++;
      // How close the decision came to a release of its queue or pair
      if (occ_rel_valid && occ_rel.qid == occ_adm.req.qid) begin
        meet_same_queue[0]++;
      end else if (occ_adm.req.qid < NUM_QUEUES) begin
        longint gap = cycle - last_rel_cycle_of_queue[occ_adm.req.qid];
        if (gap < 4) meet_same_queue[gap]++;
      end
      if (occ_rel_valid && {occ_rel.iport, occ_rel.prio} == {occ_adm.req.iport, occ_adm.req.prio})
      begin
        meet_same_pair[0]++;
      end else begin
        longint gap = cycle - last_rel_cycle_of_pair[occ_adm.req.iport][occ_adm.req.prio];
        if (gap < 4) meet_same_pair[gap]++;
      end
      if (adm_admitted(expected.code)) model_admit(occ_adm.req, expected, setting);
    end

    if (occ_rel_valid) begin
      if (rel_sent.size() == 0) begin
        fail("release event without a release");
      end else begin
        rel_t expected_rel;
        expected_rel = rel_sent.pop_front();
        if (occ_rel !== expected_rel)
          fail($sformatf("release %p, expected %p", occ_rel, expected_rel));
      end
      model_release(occ_rel, cfg_history[(cycle-1)%HISTORY]);
      last_rel_cycle_of_queue[occ_rel.qid] = cycle;
      last_rel_cycle_of_pair[occ_rel.iport][occ_rel.prio] = cycle;
    end
  endtask

  // Stimulus
  function automatic int pick_cells();
    int roll = $urandom_range(0, 99);
    if (roll < 45) return 1;
    if (roll < 80) return $urandom_range(1, 8);
    return $urandom_range(1, MTU_CELLS);
  endfunction

  function automatic cell_cnt_t random_limit(int small_max_2k);
    int roll = $urandom_range(0, 99);
    int small_max = small_max_2k * SCALE;
    if (roll < 25) return cell_cnt_t'(NUM_CELLS);
    if (roll < 60) return cell_cnt_t'($urandom_range(0, small_max));
    if (roll < 95) return cell_cnt_t'($urandom_range(0, NUM_CELLS));
    return '1;
  endfunction

  function automatic cell_cnt_t random_headroom();
    int roll = $urandom_range(0, 99);
    if (roll < 20) return '0;
    if (roll < 80) return cell_cnt_t'($urandom_range(0, 20 * SCALE));
    return cell_cnt_t'($urandom_range(0, 150 * SCALE));
  endfunction

  function automatic void randomize_limits(ref cfg_t setting, input bit mapping,
                                           input int lossless_percent);
    for (int prio = 0; prio < NUM_CLASSES; prio++) begin
      if (mapping) begin
        setting.prio[prio].pool = POOL_W'($urandom_range(0, NUM_POOLS - 1));
        setting.prio[prio].lossless = $urandom_range(0, 99) < lossless_percent;
      end
      setting.prio[prio].pg_limit = random_limit(400);
      setting.prio[prio].xoff = random_limit(300);
      setting.prio[prio].xon = cell_cnt_t'($urandom_range(0, NUM_CELLS));
      setting.prio[prio].headroom = random_headroom();
    end
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      setting.pool_size[pool] = random_limit(600);
    end
    for (int profile = 0; profile < NUM_PROFILES; profile++) begin
      setting.alpha[profile] = ALPHA_W'($urandom_range(0, ALPHA_MAX_CODE));
    end
  endfunction

  function automatic void tweak_limit(ref cfg_t setting);
    int prio = $urandom_range(0, NUM_CLASSES - 1);
    case ($urandom_range(
        0, 5
    ))
      0: setting.prio[prio].pg_limit = random_limit(400);
      1: setting.prio[prio].xoff = random_limit(300);
      2: setting.prio[prio].headroom = random_headroom();
      3: setting.pool_size[$urandom_range(0, NUM_POOLS-1)] = random_limit(600);
      4:
      setting.alpha[$urandom_range(0, NUM_PROFILES-1)] =
          ALPHA_W'($urandom_range(0, ALPHA_MAX_CODE));
      default: setting.enable = ~setting.enable;
    endcase
  endfunction

  function automatic qid_t pick_queue();
    if ($urandom_range(0, 999) < out_of_range_per_mille) begin
      return qid_t'($urandom_range(NUM_QUEUES, MAX_QUEUES - 1));
    end
    if (few_queues) return queue_set[$urandom_range(0, 3)];
    return qid_t'($urandom_range(0, NUM_QUEUES - 1));
  endfunction

  function automatic rel_t release_of(int index, bit whole);
    rel_t  release_event;
    held_t packet = held[index];
    release_event.qid = packet.qid;
    release_event.iport = packet.iport;
    release_event.prio = packet.prio;
    release_event.cells = pkt_cells_t'(packet.cells);
    release_event.headroom = packet.headroom;
    release_event.rel_queue = packet.queue_held;
    release_event.rel_shared = packet.shared_held;
    // A split release gives back the queue share first, as a multicast copy does
    if (!whole && packet.queue_held && packet.shared_held) begin
      release_event.rel_shared = 1'b0;
      held[index].queue_held   = 1'b0;
    end else begin
      held.delete(index);
    end
    return release_event;
  endfunction

  // Handshakes seen before the edge end at the next drive
  task automatic drive_inputs();
    if (aux_taken) rel_aux_valid = 1'b0;
    if (qcfg_taken) qcfg_valid = 1'b0;
    aux_taken  = 1'b0;
    qcfg_taken = 1'b0;

    // Requests
    if (traffic_on && $urandom_range(0, 99) < req_percent) begin
      req_valid = 1'b1;
      req.qid = pick_queue();
      req.iport = few_queues ? port_set[$urandom_range(0, 1)] :
          port_t'($urandom_range(0, NUM_PORTS - 1));
      req.prio = prio_t'($urandom_range(0, NUM_CLASSES - 1));
      req.cells = pkt_cells_t'(pick_cells());
      req.ecn_capable = 1'($urandom_range(0, 1));
      req.mcast = 1'b0;
      req.copy_first = 1'b1;
      req.copy_last = 1'b1;
    end else begin
      req_valid = 1'b0;
      req = adm_req_t'($urandom);
    end

    // Egress releases
    rel_egr_valid = 1'b0;
    if (held.size() > 0 && $urandom_range(0, 99) < egr_percent) begin
      rel_egr_valid = 1'b1;
      rel_egr =
          release_of($urandom_range(0, held.size() - 1), $urandom_range(0, 99) >= split_percent);
    end

    // Aux releases hold until taken
    if (!rel_aux_valid && held.size() > 0 && $urandom_range(0, 99) < aux_percent) begin
      rel_aux_valid = 1'b1;
      rel_aux = release_of($urandom_range(0, held.size() - 1), 1'b1);
    end

    // Queue settings
    if (!qcfg_valid && qcfg_queue.size() > 0) begin
      qcfg_valid = 1'b1;
      qcfg = qcfg_queue.pop_front();
    end else if (!qcfg_valid && traffic_on && $urandom_range(0, 999) < qcfg_per_mille) begin
      qcfg_valid = 1'b1;
      qcfg = qcfg_t'({$urandom, $urandom});
      qcfg.qid = few_queues && $urandom_range(0, 1) == 1 ? queue_set[$urandom_range(0, 3)] :
          qid_t'($urandom_range(0, NUM_QUEUES - 1));
      qcfg.enable = $urandom_range(0, 99) < 80;
    end

    // Settings under traffic
    if (traffic_on && $urandom_range(0, 999) < tweak_per_mille) begin
      tweak_limit(cfg);
      if ($urandom_range(0, 3) == 0) tweak_limit(cfg);
    end
    cfg_history[cycle%HISTORY] = cfg;
  endtask

  task automatic record_handshakes();
    if (req_valid && req_ready) begin
      req_sent.push_back(req);
      if (req_percent == 100) b2b_decisions++;
    end
    if (traffic_on && req_percent == 100) b2b_cycles++;
    if (rel_egr_valid) rel_sent.push_back(rel_egr);
    if (rel_aux_valid && rel_aux_ready) begin
      rel_sent.push_back(rel_aux);
      aux_taken = 1'b1;
    end
    if (qcfg_valid && qcfg_ready) begin
      qcfg_event_t write_event;
      write_event.setting = qcfg;
      write_event.cycle   = cycle;
      if (qcfg.qid < NUM_QUEUES) qcfg_sent.push_back(write_event);
      qcfg_taken = 1'b1;
    end
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
    check_events();
    drive_inputs();
    #1;
    record_handshakes();
  endtask

  // Stop requests, give every packet back and wait for the events to drain
  task automatic quiesce();
    traffic_on = 1'b0;
    egr_percent = 60;
    aux_percent = 20;
    split_percent = 0;
    while (req_sent.size() > 0 || held.size() > 0 || rel_sent.size() > 0 || rel_aux_valid
           || qcfg_valid || qcfg_sent.size() > 0 || qcfg_queue.size() > 0) begin
      step();
    end
    repeat (4) step();
    if (!model_empty()) fail("counts not zero after every packet was released");
  endtask

  task automatic run_phase(int phase);
    quiesce();
    randomize_limits(cfg, 1'b1, phase % 5 == 4 ? 0 : $urandom_range(10, 40));
    few_queues = phase % 3 != 0;
    for (int index = 0; index < 4; index++) begin
      queue_set[index] = qid_t'($urandom_range(0, NUM_QUEUES - 1));
    end
    if (phase % 4 == 1) begin
      queue_set[1] = queue_set[0];
      queue_set[2] = queue_set[0];
      queue_set[3] = queue_set[0];
    end
    port_set[0] = port_t'($urandom_range(0, NUM_PORTS - 1));
    port_set[1] = phase % 2 == 0 ? port_set[0] : port_t'($urandom_range(0, NUM_PORTS - 1));
    req_percent = phase < 4 || phase % 5 == 0 ? 100 : $urandom_range(30, 95);
    egr_percent = phase % 4 == 2 ? $urandom_range(2, 12) : $urandom_range(20, 90);
    aux_percent = $urandom_range(0, 40);
    split_percent = $urandom_range(0, 30);
    tweak_per_mille = phase % 3 == 2 ? 0 : $urandom_range(2, 60);
    qcfg_per_mille = $urandom_range(0, 20);
    out_of_range_per_mille = phase % 4 == 3 ? 20 : 0;

    // Every tenth phase fills the whole buffer: lossy pools that each could
    // take all of it, over many queues, with few releases
    if (phase % 10 == 7) begin
      for (int prio = 0; prio < NUM_CLASSES; prio++) begin
        cfg.prio[prio].pool = POOL_W'(prio % NUM_POOLS);
        cfg.prio[prio].lossless = 1'b0;
        cfg.prio[prio].pg_limit = cell_cnt_t'(NUM_CELLS);
      end
      for (int pool = 0; pool < NUM_POOLS; pool++) cfg.pool_size[pool] = cell_cnt_t'(NUM_CELLS);
      for (int profile = 0; profile < NUM_PROFILES; profile++) begin
        cfg.alpha[profile] = ALPHA_W'(ALPHA_MAX_CODE);
      end
      few_queues = 1'b0;
      req_percent = 100;
      egr_percent = 1;
      aux_percent = 0;
      tweak_per_mille = 0;
    end

    traffic_on = 1'b1;
    repeat (PHASE_CYCLES) step();
  endtask

  // Sequence
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    cycle = 0;
    errors = 0;
    traffic_on = 1'b0;
    aux_taken = 1'b0;
    qcfg_taken = 1'b0;
    req_valid = 1'b0;
    req = '0;
    rel_egr_valid = 1'b0;
    rel_egr = '0;
    rel_aux_valid = 1'b0;
    rel_aux = '0;
    qcfg_valid = 1'b0;
    qcfg = '0;
    cfg = '0;
    randomize_limits(cfg, 1'b1, 30);
    for (int index = 0; index < HISTORY; index++) cfg_history[index] = cfg;
    foreach (last_rel_cycle_of_queue[queue]) last_rel_cycle_of_queue[queue] = -100;
    foreach (last_rel_cycle_of_pair[port, prio]) last_rel_cycle_of_pair[port][prio] = -100;
    foreach (queue_live[queue]) queue_live[queue] = 1'b0;
    foreach (queue_profile[queue]) queue_profile[queue] = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Initialization walk
    init_cycles = 0;
    while (!init_done) begin
      @(negedge clk);
      init_cycles++;
      if (!init_done && (req_ready || qcfg_ready || rel_aux_ready))
        fail("ready during initialization");
      if (init_cycles > 4 * NUM_QUEUES) begin
        $display("TEST FAILED: initialization did not end");
        $finish;
      end
    end
    $display("MEASURED admission initialization cycles: %0d", init_cycles);

    // Make most queues live, one setting per cycle
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      qcfg_t setting;
      setting = '0;
      setting.qid = qid_t'(queue);
      setting.enable = queue % 16 != 5;
      setting.profile = PROFILE_W'($urandom_range(0, NUM_PROFILES - 1));
      qcfg_queue.push_back(setting);
    end
    while (qcfg_queue.size() > 0 || qcfg_valid) step();
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      run_phase(phase);
    end
    quiesce();

    // Results
    $display(
        "MEASURED admission decisions per cycle, back-to-back requests: %0.3f (%0d in %0d cycles)",
        b2b_cycles == 0 ? 0.0 : real'(b2b_decisions) / real'(b2b_cycles), b2b_decisions,
        b2b_cycles);
    for (int code = 0; code < 11; code++) begin
      adm_code_e name;
      name = adm_code_e'(code);
      $display("MEASURED verdicts %s: %0d", name.name(), code_count[code]);
    end
    $display("MEASURED admits to headroom: %0d", headroom_admits);
    for (int gap = 0; gap < 4; gap++) begin
      $display(
          "MEASURED decisions %0d cycles after a release of their queue: %0d, of their pair: %0d",
          gap, meet_same_queue[gap], meet_same_pair[gap]);
    end

    // The run must reach every verdict that unicast traffic can produce
    if (b2b_cycles == 0 || b2b_decisions != b2b_cycles)
      fail("back-to-back requests were not taken every cycle");
    for (int code = 0; code <= int'(ADM_DROP_HEADROOM); code++) begin
      if (code != int'(ADM_MARK) && code_count[code] == 0) begin
        fail($sformatf("verdict %s never produced", adm_code_e'(code)));
      end
    end
    if (headroom_admits == 0) fail("no admit to headroom");
    for (int gap = 0; gap < 4; gap++) begin
      if (meet_same_queue[gap] == 0 || meet_same_pair[gap] == 0) begin
        fail($sformatf("no decision %0d cycles after a release of its queue and pair", gap));
      end
    end
    if (req_sent.size() != 0 || rel_sent.size() != 0) fail("events missing at the end");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
