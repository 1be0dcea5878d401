// Admission decides one request per cycle against the shared-buffer counts and
// reports every decision and every release on the occupancy event port. A
// request reads its queue's counters in R0, R1 folds in everything applied since
// that read and prepares each limit margin twice (without and with the decision
// made in the same cycle), and D picks each margin by that decision's outcome.
// Decisions and releases are both reported one cycle after D and after the
// release is applied, so the event order is the order the counts see them.
// The per-queue counts in RAM are in gtm_admission_queues, the shared-buffer
// counts in gtm_admission_counts and the margins of R1 in gtm_admission_margins.
module gtm_admission
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    parameter int NUM_CELLS = 16384,
    parameter bit WRED_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Requests and in-order verdicts
    input  logic         i_req_valid,
    input  adm_req_t     i_req,
    input  logic         i_req_unset,
    output logic         o_req_ready,
    output logic         o_verdict_valid,
    output adm_verdict_t o_verdict,

    // Releases from the egress, one per cycle, never stalled
    input logic i_rel_egr_valid,
    input rel_t i_rel_egr,

    // Releases from ingress faults and flushes
    input  logic i_rel_aux_valid,
    input  rel_t i_rel_aux,
    output logic o_rel_aux_ready,

    // Per-queue enable and threshold profile
    input  logic  i_qcfg_valid,
    input  qcfg_t i_qcfg,
    output logic  o_qcfg_ready,

    // WRED register window
    input  logic     i_wred_win_valid,
    input  win_req_t i_wred_win_req,
    output logic     o_wred_win_ready,
    output win_rsp_t o_wred_win_rsp,

    // Occupancy event port
    output logic     o_occ_adm_valid,
    output occ_adm_t o_occ_adm,
    output logic     o_occ_adm_unset,
    output logic     o_occ_rel_valid,
    output occ_rel_t o_occ_rel,

    // Descriptors held by lossless copies per (ingress port, priority)
    output cell_cnt_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] o_pg_desc,

    // Counts of every (ingress port, priority) for flow control
    output pg_occ_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] o_pg_occ,

    output logic o_init_done
);

  localparam int QADDR_W = $clog2(NUM_QUEUES);
  localparam int CNT_W = CELL_CNT_W;
  localparam int MARGIN_W = CNT_W + 3;
  localparam int LLR_W = CNT_W + 12;
  localparam int PAIR_W = PORT_W + PRIO_W;
  localparam int NUM_PAIRS = 2 ** PAIR_W;
  localparam int ALPHA_UNITY = -ALPHA_MIN_LOG2;
  localparam int SHIFT_UP_MAX = ALPHA_MAX_CODE - ALPHA_UNITY;
  localparam int DT_W = CNT_W + SHIFT_UP_MAX;

  typedef logic [CNT_W-1:0] count_t;
  typedef logic signed [MARGIN_W-1:0] margin_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic [QADDR_W-1:0] qaddr_t;
  typedef logic [DT_W-1:0] threshold_t;

  typedef struct packed {
    logic                 live;
    logic [PROFILE_W-1:0] profile;
  } qstate_t;

  // Candidate pair of one margin: index 0 without the previous decision, 1 with it
  typedef margin_t [1:0] margin_pair_t;
  typedef count_t [1:0] count_pair_t;
  typedef llr_t [1:0] llr_pair_t;

  localparam logic [ALPHA_W-1:0] CODE_MAX = ALPHA_W'(ALPHA_MAX_CODE);
  localparam logic [ALPHA_W-1:0] CODE_UNITY = ALPHA_W'(ALPHA_UNITY);

  function automatic logic queue_in_range(qid_t qid);
    return int'(qid) < NUM_QUEUES;
  endfunction

  function automatic qaddr_t queue_addr(qid_t qid);
    return queue_in_range(qid) ? qaddr_t'(qid) : '0;
  endfunction

  // Dynamic threshold: free cells times 2^(code - 6), codes above 9 taken as 9
  function automatic threshold_t dynamic_threshold(margin_t free, logic [ALPHA_W-1:0] code);
    threshold_t free_cells;
    logic [ALPHA_W-1:0] clamped;
    free_cells = free < 0 ? '0 : threshold_t'(free[CNT_W-1:0]);
    clamped = code > CODE_MAX ? CODE_MAX : code;
    if (clamped >= CODE_UNITY) begin
      return free_cells << (clamped - CODE_UNITY);
    end
    return free_cells >> (CODE_UNITY - clamped);
  endfunction

  // Initialization walk
  logic   init_busy_r;
  logic   init_done_r;
  qaddr_t init_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_done_r <= 1'b0;
      init_addr_r <= '0;
    end else if (init_busy_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == qaddr_t'(NUM_QUEUES - 1)) begin
        init_busy_r <= 1'b0;
        init_done_r <= 1'b1;
      end
    end
  end

  // Handshakes
  logic req_fire;
  logic qcfg_fire;

  assign o_req_ready = init_done_r;
  assign o_qcfg_ready = init_done_r;
  assign o_rel_aux_ready = init_done_r && !i_rel_egr_valid;
  assign o_init_done = init_done_r;

  assign req_fire = i_req_valid && o_req_ready;
  assign qcfg_fire = i_qcfg_valid && o_qcfg_ready && queue_in_range(i_qcfg.qid);

  // Shared-buffer counts, kept by gtm_admission_counts
  count_t [NUM_PAIRS-1:0] share_r;
  count_t [NUM_PAIRS-1:0] head_r;
  count_t [NUM_POOLS-1:0] pool_r;
  count_t                 total_r;
  count_t                 desc_r;
  count_t                 head_sum_r;

  // Release input: the egress wins, the aux port waits
  logic                   rel_in_valid;
  rel_t                   rel_in;
  logic                   rel_valid_r;
  rel_t                   rel_r;
  logic   [   POOL_W-1:0] rel_pool_r;

  assign rel_in_valid = i_rel_egr_valid || (i_rel_aux_valid && o_rel_aux_ready);
  assign rel_in = i_rel_egr_valid ? i_rel_egr : i_rel_aux;

  // The record is reset too, because the count updates read its fields
  // every cycle and only their amounts are gated by the valid bit. We look up
  // the pool a cycle early to shorten the reserve path. That is exact because
  // a priority's pool only changes while it holds no cells.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_valid_r <= 1'b0;
      rel_r <= '0;
      rel_pool_r <= '0;
    end else begin
      rel_valid_r <= rel_in_valid;
      if (rel_in_valid) begin
        rel_r <= rel_in;
        rel_pool_r <= i_cfg.prio[rel_in.prio].pool;
      end
    end
  end

  // Release being applied this cycle
  logic   rel_shared;
  logic   rel_queue;
  pair_t  rel_pair;
  count_t rel_cells;
  count_t rel_share_sub;
  count_t rel_head_sub;
  count_t rel_total_sub;

  assign rel_shared = rel_valid_r && rel_r.rel_shared;
  assign rel_queue = rel_valid_r && rel_r.rel_queue;
  assign rel_pair = {rel_r.iport, rel_r.prio};
  assign rel_cells = count_t'(rel_r.cells);
  assign rel_share_sub = rel_shared && !rel_r.headroom ? rel_cells : '0;
  assign rel_head_sub = rel_shared && rel_r.headroom ? rel_cells : '0;
  assign rel_total_sub = rel_shared ? rel_cells : '0;

  // Decision records: w is the decision of the last cycle, being applied now,
  // and x the one before it
  logic                w_valid_r;
  logic                w_admit_r;
  logic                w_charge_r;
  logic                w_lossless_r;
  logic                w_headroom_r;
  count_t              w_cells_r;
  pair_t               w_pair_r;
  logic   [POOL_W-1:0] w_pool_r;
  qid_t                w_qid_r;
  count_t              w_adm_new_r;
  logic                x_valid_r;
  qid_t                x_qid_r;
  count_t              x_adm_new_r;
  logic                w_adds;
  logic                w_charges;

  // Every admitted copy adds to its queue and the descriptors, and only the
  // first admitted copy of a packet adds its cells to the shared counts.
  assign w_adds = w_valid_r && w_admit_r;
  assign w_charges = w_valid_r && w_charge_r;

  // R0: request read
  logic     r1_valid_r;
  adm_req_t r1_req_r;
  logic     r1_in_range_r;
  logic     r1_unset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= req_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_fire) begin
      r1_req_r      <= i_req;
      r1_in_range_r <= queue_in_range(i_req.qid);
      r1_unset_r    <= i_req_unset;
    end
  end

  // D-stage registers, declared here because R1 compares against them
  logic                         d_valid_r;
  adm_req_t                     d_req_r;
  logic                         d_live_r;
  logic                         d_unset_r;
  logic                         d_lossless_r;
  logic         [  ALPHA_W-1:0] d_alpha_r;
  logic         [   POOL_W-1:0] d_pool_r;
  logic                         d_prev_pair_r;
  logic                         d_prev_pool_r;
  logic                         d_prev_queue_r;
  margin_pair_t                 d_total_r;
  margin_pair_t                 d_desc_r;
  margin_pair_t                 d_xoff_r;
  margin_pair_t                 d_pool_room_r;
  margin_pair_t                 d_head_room_r;
  margin_pair_t                 d_pg_r;
  margin_pair_t                 d_free_r;
  count_pair_t                  d_queue_need_r;
  count_pair_t                  d_adm_r;
  count_pair_t                  d_adm_plus_r;
  llr_pair_t                    d_llr_r;
  llr_t                         d_llr_desc_r;

  // R1: queue state and forwarding, from gtm_admission_queues
  qstate_t                      r1_qstate;
  logic                         r1_live;
  count_t                       r1_adm;
  count_t                       r1_rel_base;
  count_t                       r1_rel_now;
  count_t                       r1_held;
  logic                         r1_enabled;
  logic         [PROFILE_W-1:0] r1_profile;

  gtm_admission_queues #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_queues (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init_busy   (init_busy_r),
      .i_init_addr   (init_addr_r),
      .i_req_fire    (req_fire),
      .i_req_qid     (i_req.qid),
      .i_r1_qid      (r1_req_r.qid),
      .i_rel_in_valid(rel_in_valid),
      .i_rel_in_qid  (rel_in.qid),
      .i_rel_queue   (rel_queue),
      .i_rel_qid     (rel_r.qid),
      .i_rel_cells   (rel_cells),
      .i_qcfg_fire   (qcfg_fire),
      .i_qcfg        (i_qcfg),
      .i_w_valid     (w_valid_r),
      .i_w_adds      (w_adds),
      .i_w_qid       (w_qid_r),
      .i_w_adm_new   (w_adm_new_r),
      .i_x_valid     (x_valid_r),
      .i_x_qid       (x_qid_r),
      .i_x_adm_new   (x_adm_new_r),
      .o_r1_enabled  (r1_enabled),
      .o_r1_profile  (r1_profile),
      .o_r1_adm      (r1_adm),
      .o_r1_rel_base (r1_rel_base)
  );

  assign r1_qstate = '{live: r1_enabled, profile: r1_profile};
  // A multicast copy whose queue entry is unset is decided as for a queue that is not live
  assign r1_live = r1_in_range_r && !r1_unset_r && r1_qstate.live;

  assign r1_rel_now = rel_queue && rel_r.qid == r1_req_r.qid ? rel_cells : '0;
  assign r1_held = r1_adm - r1_rel_base - r1_rel_now;

  // R1: settings of this request, sampled now
  prio_cfg_t r1_prio_cfg;
  logic [POOL_W-1:0] r1_pool;

  assign r1_prio_cfg = i_cfg.prio[r1_req_r.prio];
  assign r1_pool = r1_prio_cfg.pool;

  // R1: margins, with and without the decision now in D
  margin_pair_t r1_total_m;
  margin_pair_t r1_desc_m;
  margin_pair_t r1_xoff_m;
  margin_pair_t r1_pool_room_m;
  margin_pair_t r1_head_room_m;
  margin_pair_t r1_pg_m;
  margin_pair_t r1_free_m;
  count_pair_t r1_queue_need;
  count_pair_t r1_adm_pair;
  count_pair_t r1_adm_plus;
  llr_pair_t r1_llr;
  logic r1_prev_pair;
  logic r1_prev_pool;
  logic r1_prev_queue;
  llr_t reserve_cfg_r;

  gtm_admission_margins #(
      .NUM_CELLS(NUM_CELLS)
  ) u_margins (
      .i_clk          (i_clk),
      .i_prio_cfg     (i_cfg.prio),
      .i_pool_size    (i_cfg.pool_size),
      .i_r1_req       (r1_req_r),
      .i_r1_prio_cfg  (r1_prio_cfg),
      .i_r1_adm       (r1_adm),
      .i_r1_rel_base  (r1_rel_base),
      .i_r1_rel_now   (r1_rel_now),
      .i_d_valid      (d_valid_r),
      .i_d_req        (d_req_r),
      .i_d_pool       (d_pool_r),
      .i_w_adds       (w_adds),
      .i_w_charges    (w_charges),
      .i_w_headroom   (w_headroom_r),
      .i_w_cells      (w_cells_r),
      .i_w_pair       (w_pair_r),
      .i_w_pool       (w_pool_r),
      .i_rel_shared   (rel_shared),
      .i_rel_queue    (rel_queue),
      .i_rel_headroom (rel_r.headroom),
      .i_rel_pair     (rel_pair),
      .i_rel_pool     (rel_pool_r),
      .i_rel_cells    (rel_cells),
      .i_rel_share_sub(rel_share_sub),
      .i_rel_head_sub (rel_head_sub),
      .i_rel_total_sub(rel_total_sub),
      .i_share        (share_r),
      .i_head         (head_r),
      .i_pool         (pool_r),
      .i_total        (total_r),
      .i_desc         (desc_r),
      .i_head_sum     (head_sum_r),
      .o_total        (r1_total_m),
      .o_desc         (r1_desc_m),
      .o_xoff         (r1_xoff_m),
      .o_pool_room    (r1_pool_room_m),
      .o_head_room    (r1_head_room_m),
      .o_pg           (r1_pg_m),
      .o_free         (r1_free_m),
      .o_queue_need   (r1_queue_need),
      .o_adm          (r1_adm_pair),
      .o_adm_plus     (r1_adm_plus),
      .o_llr          (r1_llr),
      .o_prev_pair    (r1_prev_pair),
      .o_prev_pool    (r1_prev_pool),
      .o_prev_queue   (r1_prev_queue),
      .o_reserve_cfg  (reserve_cfg_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= r1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r1_valid_r) begin
      d_req_r        <= r1_req_r;
      d_live_r       <= r1_live;
      d_unset_r      <= r1_unset_r;
      d_lossless_r   <= r1_prio_cfg.lossless;
      d_alpha_r      <= i_cfg.alpha[r1_qstate.profile];
      d_pool_r       <= r1_pool;
      d_prev_pair_r  <= r1_prev_pair;
      d_prev_pool_r  <= r1_prev_pool;
      d_prev_queue_r <= r1_prev_queue;
      d_total_r      <= r1_total_m;
      d_desc_r       <= r1_desc_m;
      d_xoff_r       <= r1_xoff_m;
      d_pool_room_r  <= r1_pool_room_m;
      d_head_room_r  <= r1_head_room_m;
      d_pg_r         <= r1_pg_m;
      d_free_r       <= r1_free_m;
      d_queue_need_r <= r1_queue_need;
      d_adm_r        <= r1_adm_pair;
      d_adm_plus_r   <= r1_adm_plus;
      d_llr_r        <= r1_llr;
      d_llr_desc_r   <= r1_llr[0] + llr_t'(1);
    end
  end

  // D: pick each margin by the outcome of the decision made last cycle
  logic sel_share;
  logic sel_head;
  logic sel_pool;
  logic sel_queue;
  margin_t total_m;
  margin_t desc_m;
  margin_t xoff_m;
  margin_t pool_room_m;
  margin_t head_room_m;
  margin_t pg_m;
  margin_t free_m;
  count_t queue_need;
  threshold_t queue_threshold;
  logic queue_over;
  llr_t llr_excess;

  assign sel_share = w_charges && !w_headroom_r && d_prev_pair_r;
  assign sel_head = w_charges && w_headroom_r && d_prev_pair_r;
  assign sel_pool = w_charges && !w_headroom_r && d_prev_pool_r;
  assign sel_queue = w_adds && d_prev_queue_r;

  assign total_m = d_total_r[w_charges];
  assign desc_m = d_desc_r[w_adds];
  assign xoff_m = d_xoff_r[sel_share];
  assign pg_m = d_pg_r[sel_share];
  assign head_room_m = d_head_room_r[sel_head];
  assign pool_room_m = d_pool_room_r[sel_pool];
  assign free_m = d_free_r[sel_pool];
  assign queue_need = d_queue_need_r[sel_queue];

  assign queue_threshold = dynamic_threshold(free_m, d_alpha_r);
  assign queue_over = threshold_t'(queue_need) > queue_threshold;

  // NUM_CELLS - D <= LLR, rearranged so that only this add is left for D
  assign llr_excess = (w_adds && !w_charges ? d_llr_desc_r : d_llr_r[w_adds]) + reserve_cfg_r;

  // A later copy of a multicast packet whose cells are already held
  logic pkt_held_r;
  logic pkt_headroom_r;
  logic later_copy;

  assign later_copy = d_req_r.mcast && !d_req_r.copy_first && pkt_held_r;

  // WRED ramps
  logic wred_hit;
  adm_code_e wred_code;

  if (WRED_EN) begin : g_wred
    gtm_wred u_wred (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_win_valid    (i_wred_win_valid),
        .i_win_req      (i_wred_win_req),
        .o_win_ready    (o_wred_win_ready),
        .o_win_rsp      (o_wred_win_rsp),
        .i_r1_valid     (r1_valid_r),
        .i_r1_lossy     (!r1_prio_cfg.lossless),
        .i_r1_profile   (r1_qstate.profile),
        .i_r1_held      (r1_held),
        .i_r1_prev_cells(count_t'(d_req_r.cells)),
        .i_d_prev_added (sel_queue),
        .i_d_ecn_capable(d_req_r.ecn_capable),
        .o_d_hit        (wred_hit),
        .o_d_code       (wred_code)
    );
  end else begin : g_no_wred
    logic unused_wred;

    assign wred_hit = 1'b0;
    assign wred_code = ADM_ADMIT;
    assign o_wred_win_ready = i_wred_win_valid;
    assign o_wred_win_rsp = '0;
    assign unused_wred = ^{i_wred_win_req, r1_held, d_req_r.ecn_capable};
  end

  // D: verdict, first rule that applies
  adm_verdict_t verdict;
  logic admit;

  always_comb begin
    verdict = '{code: ADM_ADMIT, headroom: 1'b0};
    if (!d_live_r) begin
      verdict.code = ADM_DROP_DISABLED;
    end else if (later_copy) begin
      verdict.headroom = pkt_headroom_r;
      if (d_lossless_r) begin
        if (desc_m < 0) begin
          verdict.code = ADM_DROP_DESC;
        end
      end else if (queue_over) begin
        verdict.code = ADM_DROP_QUEUE;
      end else if (llr_excess >= 0) begin
        verdict.code = ADM_DROP_DESC;
      end else if (wred_hit) begin
        verdict.code = wred_code;
      end
    end else if (total_m < 0) begin
      verdict.code = ADM_DROP_BUFFER;
    end else if (d_lossless_r) begin
      if (desc_m < 0) begin
        verdict.code = ADM_DROP_DESC;
      end else if (xoff_m >= 0 && pool_room_m >= 0) begin
        verdict.code = ADM_ADMIT;
      end else if (head_room_m >= 0) begin
        verdict.headroom = 1'b1;
      end else begin
        verdict.code = ADM_DROP_HEADROOM;
      end
    end else begin
      if (pool_room_m < 0) begin
        verdict.code = ADM_DROP_POOL;
      end else if (queue_over) begin
        verdict.code = ADM_DROP_QUEUE;
      end else if (pg_m < 0) begin
        verdict.code = ADM_DROP_PG;
      end else if (llr_excess >= 0) begin
        verdict.code = ADM_DROP_DESC;
      end else if (wred_hit) begin
        verdict.code = wred_code;
      end
    end
  end

  assign admit = adm_admitted(verdict.code);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_held_r <= 1'b0;
      pkt_headroom_r <= 1'b0;
    end else if (d_valid_r) begin
      if (d_req_r.copy_first || !pkt_held_r) begin
        pkt_held_r <= admit;
        pkt_headroom_r <= verdict.headroom;
      end
    end
  end

  // D: decision record and reports
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_admit_r <= 1'b0;
      w_charge_r <= 1'b0;
      w_lossless_r <= 1'b0;
      w_headroom_r <= 1'b0;
      w_cells_r <= '0;
      w_pair_r <= '0;
      w_pool_r <= '0;
      w_qid_r <= '0;
      w_adm_new_r <= '0;
      x_valid_r <= 1'b0;
      x_qid_r <= '0;
      x_adm_new_r <= '0;
      o_occ_adm_valid <= 1'b0;
      o_occ_rel_valid <= 1'b0;
    end else begin
      w_valid_r <= d_valid_r;
      w_admit_r <= d_valid_r && admit;
      w_charge_r <= d_valid_r && admit && !later_copy;
      w_lossless_r <= d_lossless_r;
      x_valid_r <= w_valid_r;
      o_occ_adm_valid <= d_valid_r;
      o_occ_rel_valid <= rel_valid_r;
      if (d_valid_r) begin
        w_headroom_r <= verdict.headroom;
        w_cells_r <= count_t'(d_req_r.cells);
        w_pair_r <= {d_req_r.iport, d_req_r.prio};
        w_pool_r <= d_pool_r;
        w_qid_r <= d_req_r.qid;
        w_adm_new_r <= admit ? d_adm_plus_r[sel_queue] : d_adm_r[sel_queue];
      end
      if (w_valid_r) begin
        x_qid_r <= w_qid_r;
        x_adm_new_r <= w_adm_new_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_valid_r) begin
      o_occ_adm <= '{req: d_req_r, verdict: verdict};
      o_occ_adm_unset <= d_unset_r;
    end
    if (rel_valid_r) begin
      o_occ_rel <= rel_r;
    end
  end

  assign o_verdict_valid = o_occ_adm_valid;
  assign o_verdict = o_occ_adm.verdict;

  // Count updates: last cycle's decision adds, this cycle's release subtracts
  gtm_admission_counts u_counts (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_w_adds       (w_adds),
      .i_w_charges    (w_charges),
      .i_w_lossless   (w_lossless_r),
      .i_w_headroom   (w_headroom_r),
      .i_w_cells      (w_cells_r),
      .i_w_pair       (w_pair_r),
      .i_w_pool       (w_pool_r),
      .i_rel_queue    (rel_queue),
      .i_rel_pair     (rel_pair),
      .i_rel_lossless (i_cfg.prio[rel_r.prio].lossless),
      .i_rel_pool     (rel_pool_r),
      .i_rel_share_sub(rel_share_sub),
      .i_rel_head_sub (rel_head_sub),
      .i_rel_total_sub(rel_total_sub),
      .o_share        (share_r),
      .o_head         (head_r),
      .o_pool         (pool_r),
      .o_total        (total_r),
      .o_desc         (desc_r),
      .o_head_sum     (head_sum_r),
      .o_pg_desc      (o_pg_desc),
      .o_pg_occ       (o_pg_occ)
  );

  // Settings that admission does not read
  logic unused_inputs;

  assign unused_inputs = ^{i_cfg.enable, i_cfg.port, i_cfg.node, r1_prio_cfg.xon};

`ifndef SYNTHESIS
  logic     [2:0] req_history_r;
  adm_req_t       req_held_r    [3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_history_r <= '0;
    end else begin
      req_history_r <= {req_history_r[1:0], req_fire};
    end
    req_held_r[0] <= i_req;
    req_held_r[1] <= req_held_r[0];
    req_held_r[2] <= req_held_r[1];
  end

  // Cells the queue holds before this decision
  count_t queue_held;

  assign queue_held = queue_need - count_t'(d_req_r.cells);

  // One decision per cycle, three cycles after the request, in request order
  a_decision_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_verdict_valid == req_history_r[2]);

  a_verdict_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_verdict_valid |-> o_occ_adm.req == req_held_r[2]);

  a_one_decision_in_flight_per_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d_valid_r |=> o_occ_adm_valid && w_valid_r);

  // Handshakes
  a_requests_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> init_done_r);

  a_releases_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_egr_valid || i_rel_aux_valid |-> init_done_r);

  a_aux_waits_for_egress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rel_aux_ready |-> !i_rel_egr_valid);

  a_one_release_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_valid_r |=> o_occ_rel_valid);

  // Counts never go negative
  a_queue_count_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d_valid_r && d_live_r |-> int'(queue_held) <= NUM_CELLS);

  a_later_copy_admits_no_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_charges |-> w_adds);

  a_unset_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_occ_adm_valid && o_occ_adm_unset |-> o_occ_adm.verdict.code == ADM_DROP_DISABLED);

  a_admitted_cells_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_adds |-> int'(w_cells_r) > 0);
`endif

endmodule
