// Admission unit testbench with its own model of the admission rules
module tb_admission
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 512,
    parameter int NUM_CELLS  = 2048,
    parameter bit WRED_EN    = 1'b0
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
  cell_cnt_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] pg_desc;
  logic         wred_win_valid;
  win_req_t     wred_win_req;
  logic         wred_win_ready;
  win_rsp_t     wred_win_rsp;

  gtm_admission #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_CELLS (NUM_CELLS),
      .WRED_EN   (WRED_EN)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_req_valid    (req_valid),
      .i_req          (req),
      .i_req_unset    (1'b0),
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
      .i_wred_win_valid(wred_win_valid),
      .i_wred_win_req (wred_win_req),
      .o_wred_win_ready(wred_win_ready),
      .o_wred_win_rsp (wred_win_rsp),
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
  longint pg_desc_model[NUM_PORTS][NUM_CLASSES];
  bit pg_desc_pending;
  int pg_desc_pending_port;
  int pg_desc_pending_prio;

  // Multicast packet being decided: a copy has been admitted, and its headroom bit
  bit copy_held;
  bit copy_headroom;

  // Model of the WRED ramps and the random number register
  typedef struct {
    bit enable;
    bit mark_max;
    longint min;
    longint max;
    longint slope;
  } ramp_t;

  ramp_t ramp[NUM_PROFILES];
  bit [31:0] lfsr;
  longint ramp_decisions;

  // WRED writes under traffic, applied to the decisions from their cycle on
  typedef struct {
    longint cycle;
    int offset;
    logic [31:0] data;
  } wred_write_t;

  wred_write_t wred_writes[$];
  int wred_per_mille;
  int wred_traffic_writes;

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
  int mcast_percent;
  int copies_left;
  bit copy_queues[qid_t];
  int force_prio;
  int force_cells;
  int force_iport;
  adm_req_t copy_template;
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
  int later_copies;
  int later_copy_drops;
  int reserve_lossy_drops;
  int reserve_lossless_drops;
  int reserve_lossless_admits;
  bit reserve_phase;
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
  function automatic bit [31:0] lfsr_advance(bit [31:0] state);
    for (int step = 0; step < 32; step++) state = (state >> 1) ^ (state[0] ? 32'h80200003 : 32'h0);
    return state;
  endfunction

  function automatic adm_verdict_t model_decide(adm_req_t request, cfg_t setting,
                                                longint random);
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

    // A later copy finds its packet's cells held and is checked only by its
    // queue and the descriptors
    if (request.mcast && !request.copy_first && copy_held) begin
      result.headroom = copy_headroom;
      if (setting.prio[prio].lossless) begin
        if (descs + 1 > NUM_CELLS) result.code = ADM_DROP_DESC;
        return result;
      end
      code = int'(setting.alpha[queue_profile[queue]]);
      // A pool above its size (after its size was lowered) has no free cells
      free_cells = pool_size - pool_cells[pool];
      if (free_cells < 0) free_cells = 0;
      threshold = code >= 6 ? free_cells << (code - 6) : free_cells >> (6 - code);
      if (queue_cells[queue] + cells > threshold) begin
        result.code = ADM_DROP_QUEUE;
      end else if (NUM_CELLS - descs <= model_reserve(setting)) begin
        result.code = ADM_DROP_DESC;
      end else if (WRED_EN && ramp[queue_profile[queue]].enable) begin
        ramp_t  profile_ramp = ramp[queue_profile[queue]];
        longint held_cells = queue_cells[queue];
        ramp_decisions++;
        if (held_cells >= profile_ramp.max) begin
          result.code = request.ecn_capable && profile_ramp.mark_max ? ADM_MARK : ADM_DROP_WRED_MAX;
        end else if (held_cells > profile_ramp.min &&
                     (held_cells - profile_ramp.min) * profile_ramp.slope > random) begin
          result.code = request.ecn_capable ? ADM_MARK : ADM_DROP_WRED;
        end
      end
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
    end else if (WRED_EN && ramp[queue_profile[queue]].enable) begin
      ramp_t  profile_ramp = ramp[queue_profile[queue]];
      longint held_cells = queue_cells[queue];
      ramp_decisions++;
      if (held_cells >= profile_ramp.max) begin
        result.code = request.ecn_capable && profile_ramp.mark_max ? ADM_MARK : ADM_DROP_WRED_MAX;
      end else if (held_cells > profile_ramp.min &&
                   (held_cells - profile_ramp.min) * profile_ramp.slope > random) begin
        result.code = request.ecn_capable ? ADM_MARK : ADM_DROP_WRED;
      end
    end
    return result;
  endfunction

  // Admitting codes listed here, not taken from the package, because the
  // design's admit decision calls the package function
  function automatic bit model_admits(adm_code_e code);
    return code inside {ADM_ADMIT, ADM_MARK};
  endfunction

  function automatic void model_admit(adm_req_t request, adm_verdict_t result, cfg_t setting,
                                     bit later);
    int port = int'(request.iport);
    int prio = int'(request.prio);
    held_t packet;
    queue_cells[request.qid] += request.cells;
    descs += 1;
    if (later) begin
      // queue share only
    end else if (result.headroom) begin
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
    packet.shared_held = !later;
    held.push_back(packet);
  endfunction

  function automatic void model_release(rel_t release_event, cfg_t setting);
    int port = int'(release_event.iport);
    int prio = int'(release_event.prio);
    int pool = int'(setting.prio[prio].pool);
    if (release_event.rel_queue) begin
      queue_cells[release_event.qid] -= release_event.cells;
      descs -= 1;
      if (setting.prio[prio].lossless) pg_desc_model[port][prio] -= 1;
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

    // Lossless descriptors: a decision counts from the cycle after its
    // report, a release from its report
    if (pg_desc_pending) pg_desc_model[pg_desc_pending_port][pg_desc_pending_prio] += 1;
    pg_desc_pending = 1'b0;

    // A window write in cycle w reaches R1 in w+1 and the decisions from w+3
    while (wred_writes.size() > 0 && wred_writes[0].cycle <= cycle - 3) begin
      wred_write_t write_event;
      write_event = wred_writes.pop_front();
      apply_wred_write(write_event.offset, write_event.data);
    end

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
      longint random;
      if (req_sent.size() == 0) begin
        fail("decision without a request");
      end else begin
        expected_req = req_sent.pop_front();
        if (occ_adm.req !== expected_req) begin
          fail($sformatf("event request %p, expected %p", occ_adm.req, expected_req));
        end
      end
      if (verdict !== occ_adm.verdict) fail("verdict differs from the admission event");
      random = lfsr & 32'hFFFFF;
      if (WRED_EN && !setting.prio[occ_adm.req.prio].lossless) lfsr = lfsr_advance(lfsr);
      expected = model_decide(occ_adm.req, setting, random);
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
      if (occ_adm.verdict !== expected) begin
        $display("  counts: mcast %0d first %0d held %0d, model pool %0d of %0d, queue %0d, descs %0d; dut pool %0d total %0d desc %0d",
                 occ_adm.req.mcast, occ_adm.req.copy_first, copy_held,
                 pool_cells[setting.prio[occ_adm.req.prio].pool], setting.pool_size[setting.prio[occ_adm.req.prio].pool],
                 occ_adm.req.qid < NUM_QUEUES ? queue_cells[occ_adm.req.qid] : -1, descs,
                 dut.pool_r[setting.prio[occ_adm.req.prio].pool], dut.total_r, dut.desc_r);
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
      begin
        bit later;
        later = occ_adm.req.mcast && !occ_adm.req.copy_first && copy_held;
        if (later) begin
          later_copies++;
          if (!model_admits(expected.code)) later_copy_drops++;
        end
        if (model_admits(expected.code)) begin
          model_admit(occ_adm.req, expected, setting, later);
          if (setting.prio[occ_adm.req.prio].lossless) begin
            pg_desc_pending = 1'b1;
            pg_desc_pending_port = int'(occ_adm.req.iport);
            pg_desc_pending_prio = int'(occ_adm.req.prio);
          end
        end
        if (!later) begin
          copy_held = model_admits(expected.code);
          copy_headroom = expected.headroom;
        end
        if (reserve_phase) begin
          if (setting.prio[occ_adm.req.prio].lossless) begin
            if (model_admits(expected.code)) reserve_lossless_admits++;
            else if (expected.code != ADM_DROP_DISABLED) reserve_lossless_drops++;
          end else if (expected.code == ADM_DROP_DESC) begin
            reserve_lossy_drops++;
          end
        end
      end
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

    foreach (pg_desc_model[port, prio]) begin
      if (longint'(pg_desc[port][prio]) != pg_desc_model[port][prio]) begin
        fail($sformatf("lossless descriptors of port %0d prio %0d: %0d, model %0d", port, prio,
                       pg_desc[port][prio], pg_desc_model[port][prio]));
      end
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
    if (traffic_on && $urandom_range(0, 99) < req_percent && copies_left > 0) begin
      // Next copy of a multicast packet, to a queue of its own
      req_valid = 1'b1;
      req = copy_template;
      req.qid = pick_queue();
      // A queue takes at most one copy of a packet
      while (copy_queues.exists(req.qid)) req.qid = qid_t'($urandom_range(0, NUM_QUEUES - 1));
      req.copy_first = 1'b0;
      req.copy_last = copies_left == 1;
    end else if (traffic_on && $urandom_range(0, 99) < req_percent) begin
      req_valid = 1'b1;
      req.qid = pick_queue();
      req.iport = few_queues ? port_set[$urandom_range(0, 1)] :
          port_t'($urandom_range(0, NUM_PORTS - 1));
      req.prio = prio_t'($urandom_range(0, NUM_CLASSES - 1));
      req.cells = pkt_cells_t'(pick_cells());
      req.ecn_capable = 1'($urandom_range(0, 1));
      if (force_prio >= 0) req.prio = prio_t'(force_prio);
      if (force_cells > 0) req.cells = pkt_cells_t'(force_cells);
      if (force_iport >= 0) req.iport = port_t'(force_iport);
      req.mcast = 1'b0;
      req.copy_first = 1'b1;
      req.copy_last = 1'b1;
      if ($urandom_range(0, 99) < mcast_percent) begin
        copies_left = $urandom_range(0, 3) == 0 ? NUM_PORTS : $urandom_range(1, NUM_PORTS);
        copy_template = req;
        copy_template.mcast = 1'b1;
        req = copy_template;
        req.copy_first = 1'b1;
        req.copy_last = copies_left == 1;
      end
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
      if (req.mcast) begin
        if (req.copy_first) copy_queues.delete();
        copy_queues[req.qid] = 1'b1;
        copies_left = req.copy_last ? 0 : copies_left - 1;
      end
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

  // Per-cycle checks and drive, in a process of their own. Verilator inlines
  // a task at every call, and the sequence calls step() from many places.
  // A step asked for at a falling edge waits for the next one, as a wait for
  // the edge would.
  bit step_wanted;
  time step_asked;
  event step_done;

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    step_wanted = 1'b0;
    forever begin
      @(negedge clk);
      if (step_wanted && $time > step_asked) begin
        cycle++;
        if (cycle > WATCHDOG_CYCLES) begin
          $display("TEST FAILED: watchdog after %0d cycles", cycle);
          $finish;
        end
        check_events();
        drive_inputs();
        #1;
        record_handshakes();
        step_wanted = 1'b0;
        ->step_done;
      end
    end
  end

  task automatic step();
    step_wanted = 1'b1;
    step_asked  = $time;
    @(step_done);
  endtask

  // Stop requests, give every packet back and wait for the events to drain
  task automatic quiesce();
    traffic_on = 1'b0;
    copies_left = 0;
    egr_percent = 60;
    aux_percent = 20;
    split_percent = 0;
    while (req_sent.size() > 0 || held.size() > 0 || rel_sent.size() > 0 || rel_aux_valid
           || wred_writes.size() > 0
           || qcfg_valid || qcfg_sent.size() > 0 || qcfg_queue.size() > 0) begin
      step();
    end
    repeat (4) step();
    if (!model_empty()) fail("counts not zero after every packet was released");
  endtask

  function automatic void apply_wred_write(int offset, logic [31:0] data);
    int profile = offset / 16;
    if (offset == 16'h80) begin
      lfsr = data;
      return;
    end
    case (offset % 16)
      0: ramp[profile].min = longint'(data[14:0]);
      4: ramp[profile].max = longint'(data[14:0]);
      8: ramp[profile].slope = longint'(data[15:0]);
      default: begin
        ramp[profile].enable   = data[0];
        ramp[profile].mark_max = data[1];
      end
    endcase
  endfunction

  // One access to the WRED window, answered in its own cycle
  task automatic wred_access(input bit write, input int offset, input logic [31:0] data,
                             input bit expect_error, output logic [31:0] rdata);
    wred_win_valid = 1'b1;
    wred_win_req = '{write: write, addr: 16'(16'h0600 + offset), wdata: data};
    #1;
    if (wred_win_ready !== 1'b1) fail($sformatf("WRED window 0x%0h not answered", offset));
    if (wred_win_rsp.error !== expect_error) begin
      fail($sformatf("WRED window 0x%0h error %b, expected %b", offset, wred_win_rsp.error,
                     expect_error));
    end
    rdata = wred_win_rsp.rdata;
    step();
    wred_win_valid = 1'b0;
  endtask

  task automatic wred_expect(int offset, logic [31:0] expected);
    logic [31:0] rdata;
    wred_access(1'b0, offset, '0, 1'b0, rdata);
    if (rdata !== expected) begin
      fail($sformatf("WRED register 0x%0h reads 0x%0h, expected 0x%0h", offset, rdata, expected));
    end
  endtask

  // New ramps and seed while no decisions are in flight
  task automatic program_wred(int phase);
    logic [31:0] rdata;
    int span;
    wred_expect(16'h80, lfsr);
    for (int profile = 0; profile < NUM_PROFILES; profile++) begin
      ramp[profile].enable = $urandom_range(0, 99) < 80;
      ramp[profile].mark_max = $urandom_range(0, 1);
      ramp[profile].min = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, 150 * SCALE);
      span = $urandom_range(0, 9) == 0 ? $urandom_range(0, 3) : $urandom_range(1, 300 * SCALE);
      ramp[profile].max = ramp[profile].min + span - ($urandom_range(0, 9) == 0 ? 5 : 0);
      if (ramp[profile].max < 0) ramp[profile].max = 0;
      case ($urandom_range(0, 3))
        0: ramp[profile].slope = $urandom_range(0, 255);
        1: ramp[profile].slope = $urandom_range(0, 8191);
        2: ramp[profile].slope = $urandom_range(0, 65535);
        default: ramp[profile].slope = 65535;
      endcase
      wred_access(1'b1, 16 * profile, 32'(ramp[profile].min), 1'b0, rdata);
      wred_access(1'b1, 16 * profile + 4, 32'(ramp[profile].max), 1'b0, rdata);
      wred_access(1'b1, 16 * profile + 8, 32'(ramp[profile].slope), 1'b0, rdata);
      wred_access(1'b1, 16 * profile + 12, {30'b0, ramp[profile].mark_max, ramp[profile].enable},
                  1'b0, rdata);
    end
    wred_expect(16 * (phase % NUM_PROFILES) + 4, 32'(ramp[phase%NUM_PROFILES].max));
    wred_expect(16 * (phase % NUM_PROFILES) + 12,
                {30'b0, ramp[phase%NUM_PROFILES].mark_max, ramp[phase%NUM_PROFILES].enable});
    // A zero seed and an unmapped word are refused
    wred_access(1'b1, 16'h80, 32'h0, 1'b1, rdata);
    wred_access(1'b0, 16'h84 + 4 * (phase % 8), 32'h0, 1'b1, rdata);
    wred_expect(16'h80, lfsr);
    if (phase % 2 == 0) begin
      lfsr = $urandom();
      if (lfsr == 0) lfsr = 1;
      wred_access(1'b1, 16'h80, lfsr, 1'b0, rdata);
    end
  endtask

  // A seed or one ramp field written while decisions go on
  task automatic wred_write_under_traffic();
    wred_write_t write_event;
    logic [31:0] rdata;
    if ($urandom_range(0, 3) == 0) begin
      write_event.offset = 16'h80;
      write_event.data = $urandom_range(1, 32'hFFFF_FFFF);
    end else begin
      write_event.offset = 16 * $urandom_range(0, NUM_PROFILES - 1) + 4 * $urandom_range(0, 3);
      write_event.data = $urandom_range(0, 300 * SCALE);
      if (write_event.offset % 16 == 12) write_event.data = $urandom_range(0, 3);
    end
    write_event.cycle = cycle;
    wred_writes.push_back(write_event);
    wred_traffic_writes++;
    wred_access(1'b1, write_event.offset, write_event.data, 1'b0, rdata);
  endtask

  task automatic run_phase(int phase);
    quiesce();
    if (WRED_EN) program_wred(phase);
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
    mcast_percent = phase % 2 == 1 ? $urandom_range(5, 40) : 0;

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
    wred_per_mille = WRED_EN && phase % 3 == 1 ? $urandom_range(5, 40) : 0;
    repeat (PHASE_CYCLES) begin
      step();
      if ($urandom_range(0, 999) < wred_per_mille) wred_write_under_traffic();
    end
  endtask

  // Lossy multicast of one cell to 16 queues takes the descriptors down to
  // the lossless reserve, and lossless traffic within its pool and headroom
  // is then admitted in full
  task automatic reserve_phase_run();
    quiesce();
    for (int prio = 0; prio < NUM_CLASSES; prio++) begin
      cfg.prio[prio].pool = '0;
      cfg.prio[prio].lossless = 1'b0;
      cfg.prio[prio].pg_limit = cell_cnt_t'(NUM_CELLS);
      cfg.prio[prio].xoff = cell_cnt_t'(NUM_CELLS);
      cfg.prio[prio].headroom = '0;
    end
    cfg.prio[7].pool = POOL_W'(1);
    cfg.prio[7].lossless = 1'b1;
    cfg.prio[7].xoff = cell_cnt_t'(NUM_CELLS / 8);
    cfg.prio[7].headroom = cell_cnt_t'(NUM_CELLS / 128);
    cfg.pool_size[0] = cell_cnt_t'(NUM_CELLS - NUM_CELLS / 4);
    cfg.pool_size[1] = cell_cnt_t'(NUM_CELLS / 8);
    cfg.pool_size[2] = '0;
    cfg.pool_size[3] = '0;
    for (int profile = 0; profile < NUM_PROFILES; profile++) begin
      cfg.alpha[profile] = ALPHA_W'(ALPHA_MAX_CODE);
    end
    few_queues = 1'b0;
    req_percent = 100;
    egr_percent = 0;
    aux_percent = 0;
    split_percent = 0;
    tweak_per_mille = 0;
    qcfg_per_mille = 0;
    out_of_range_per_mille = 0;
    reserve_phase = 1'b1;

    mcast_percent = 100;
    force_prio = 0;
    force_cells = 1;
    traffic_on = 1'b1;
    repeat (NUM_CELLS) step();

    traffic_on = 1'b0;
    copies_left = 0;
    repeat (8) step();
    mcast_percent = 0;
    force_prio = 7;
    force_iport = 3;
    traffic_on = 1'b1;
    repeat (NUM_CELLS / 8 + NUM_CELLS / 128) step();
    traffic_on = 1'b0;
    repeat (8) step();

    reserve_phase = 1'b0;
    force_prio = -1;
    force_cells = 0;
    force_iport = -1;
    quiesce();
  endtask

  // Sequence
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    cycle = 0;
    errors = 0;
    traffic_on = 1'b0;
    copies_left = 0;
    copy_held = 1'b0;
    copy_headroom = 1'b0;
    mcast_percent = 0;
    force_prio = -1;
    force_cells = 0;
    force_iport = -1;
    reserve_phase = 1'b0;
    pg_desc_pending = 1'b0;
    foreach (pg_desc_model[port, prio]) pg_desc_model[port][prio] = 0;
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
    wred_win_valid = 1'b0;
    wred_win_req = '0;
    lfsr = 32'h1;
    ramp_decisions = 0;
    wred_per_mille = 0;
    wred_traffic_writes = 0;
    foreach (ramp[profile]) ramp[profile] = '{0, 0, 0, 0, 0};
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
    // Without WRED the window reads as zero and ignores writes
    if (!WRED_EN) begin
      logic [31:0] rdata;
      wred_access(1'b1, 16'h04, 32'h1234, 1'b0, rdata);
      wred_expect(16'h04, 32'h0);
      wred_expect(16'h80, 32'h0);
    end

    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      run_phase(phase);
    end
    reserve_phase_run();
    if (WRED_EN) wred_expect(16'h80, lfsr);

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
    $display("MEASURED later multicast copies: %0d decided, %0d dropped", later_copies, later_copy_drops);
    $display("MEASURED descriptor reserve: %0d lossy copies dropped for descriptors, %0d lossless admitted, %0d lossless dropped",
             reserve_lossy_drops, reserve_lossless_admits, reserve_lossless_drops);
    if (WRED_EN) begin
      $display("MEASURED decisions on an enabled WRED ramp: %0d, WRED writes under traffic: %0d",
               ramp_decisions, wred_traffic_writes);
      if (wred_traffic_writes == 0) fail("no WRED write under traffic");
    end
    for (int gap = 0; gap < 4; gap++) begin
      $display(
          "MEASURED decisions %0d cycles after a release of their queue: %0d, of their pair: %0d",
          gap, meet_same_queue[gap], meet_same_pair[gap]);
    end

    // The run must reach every verdict that unicast traffic can produce
    if (b2b_cycles == 0 || b2b_decisions != b2b_cycles)
      fail("back-to-back requests were not taken every cycle");
    for (int code = 0; code <= int'(WRED_EN ? ADM_DROP_WRED_MAX : ADM_DROP_HEADROOM); code++) begin
      if ((WRED_EN || code != int'(ADM_MARK)) && code_count[code] == 0) begin
        fail($sformatf("verdict %s never produced", adm_code_e'(code)));
      end
    end
    if (headroom_admits == 0) fail("no admit to headroom");
    if (later_copies == 0 || later_copy_drops == 0) fail("no later multicast copy decided or dropped");
    if (reserve_lossy_drops == 0) fail("lossy multicast never reached the descriptor reserve");
    if (reserve_lossless_admits == 0 || reserve_lossless_drops != 0)
      fail("lossless traffic dropped, or none sent, after lossy multicast took the descriptors");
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
