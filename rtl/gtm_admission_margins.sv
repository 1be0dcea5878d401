// R1 stage of admission: folds last cycle's decision and this cycle's release
// into the counts a request read, and prepares every limit margin twice, without
// and with the decision now in D, so that D only picks one of each pair. It
// also keeps the configured part of the lossless descriptor reserve.
module gtm_admission_margins
  import gtm_pkg::*;
#(
    parameter int NUM_CELLS = 16384
) (
    input logic i_clk,

    // Priority and pool settings
    input prio_cfg_t [NUM_CLASSES-1:0] i_prio_cfg,
    input cell_cnt_t [  NUM_POOLS-1:0] i_pool_size,

    // Request in R1, with its queue's counts and settings
    input adm_req_t  i_r1_req,
    input prio_cfg_t i_r1_prio_cfg,
    input cell_cnt_t i_r1_adm,
    input cell_cnt_t i_r1_rel_base,
    input cell_cnt_t i_r1_rel_now,

    // Decision in D, whose outcome is known only at the next edge
    input logic                  i_d_valid,
    input adm_req_t              i_d_req,
    input logic     [POOL_W-1:0] i_d_pool,

    // Decision being applied
    input logic                          i_w_adds,
    input logic                          i_w_charges,
    input logic                          i_w_headroom,
    input cell_cnt_t                     i_w_cells,
    input logic      [PORT_W+PRIO_W-1:0] i_w_pair,
    input logic      [       POOL_W-1:0] i_w_pool,

    // Release being applied
    input logic                          i_rel_shared,
    input logic                          i_rel_queue,
    input logic                          i_rel_headroom,
    input logic      [PORT_W+PRIO_W-1:0] i_rel_pair,
    input logic      [       POOL_W-1:0] i_rel_pool,
    input cell_cnt_t                     i_rel_cells,
    input cell_cnt_t                     i_rel_share_sub,
    input cell_cnt_t                     i_rel_head_sub,
    input cell_cnt_t                     i_rel_total_sub,

    // Shared-buffer counts
    input cell_cnt_t [2**(PORT_W+PRIO_W)-1:0] i_share,
    input cell_cnt_t [2**(PORT_W+PRIO_W)-1:0] i_head,
    input cell_cnt_t [         NUM_POOLS-1:0] i_pool,
    input cell_cnt_t                          i_total,
    input cell_cnt_t                          i_desc,
    input cell_cnt_t                          i_head_sum,

    // Margin pairs, index 0 without the decision in D and 1 with it
    output logic      [1:0][ CELL_CNT_W+2:0] o_total,
    output logic      [1:0][ CELL_CNT_W+2:0] o_desc,
    output logic      [1:0][ CELL_CNT_W+2:0] o_xoff,
    output logic      [1:0][ CELL_CNT_W+2:0] o_pool_room,
    output logic      [1:0][ CELL_CNT_W+2:0] o_head_room,
    output logic      [1:0][ CELL_CNT_W+2:0] o_pg,
    output logic      [1:0][ CELL_CNT_W+2:0] o_free,
    output cell_cnt_t [1:0]                  o_queue_need,
    output cell_cnt_t [1:0]                  o_adm,
    output cell_cnt_t [1:0]                  o_adm_plus,
    output logic      [1:0][CELL_CNT_W+11:0] o_llr,

    // Whether the decision in D shares the request's pair, pool or queue
    output logic o_prev_pair,
    output logic o_prev_pool,
    output logic o_prev_queue,

    // Configured part of the descriptor reserve check, one cycle late
    output logic [CELL_CNT_W+11:0] o_reserve_cfg
);

  localparam int CNT_W = CELL_CNT_W;
  localparam int MARGIN_W = CNT_W + 3;
  localparam int LLR_W = CNT_W + 12;
  localparam int PAIR_W = PORT_W + PRIO_W;
  localparam int NUM_PAIRS = 2 ** PAIR_W;

  typedef logic [CNT_W-1:0] count_t;
  typedef logic signed [MARGIN_W-1:0] margin_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic [PAIR_W-1:0] pair_t;

  typedef margin_t [1:0] margin_pair_t;
  typedef count_t [1:0] count_pair_t;
  typedef llr_t [1:0] llr_pair_t;

  localparam margin_t CELLS_MARGIN = margin_t'(NUM_CELLS);
  localparam llr_t CELLS_LLR = llr_t'(NUM_CELLS);

  function automatic margin_t as_margin(count_t value);
    return margin_t'(value);
  endfunction

  function automatic llr_t as_llr(count_t value);
    return llr_t'(value);
  endfunction

  // Inputs under the names that gtm_admission gives them
  adm_req_t                  r1_req_r;
  prio_cfg_t                 r1_prio_cfg;
  logic      [   POOL_W-1:0] r1_pool;
  count_t                    r1_adm;
  count_t                    r1_rel_base;
  count_t                    r1_rel_now;
  logic                      d_valid_r;
  adm_req_t                  d_req_r;
  logic      [   POOL_W-1:0] d_pool_r;
  logic                      w_adds;
  logic                      w_charges;
  logic                      w_headroom_r;
  count_t                    w_cells_r;
  pair_t                     w_pair_r;
  logic      [   POOL_W-1:0] w_pool_r;
  logic                      rel_shared;
  logic                      rel_queue;
  logic                      rel_headroom;
  pair_t                     rel_pair;
  logic      [   POOL_W-1:0] rel_pool_r;
  count_t                    rel_cells;
  count_t                    rel_share_sub;
  count_t                    rel_head_sub;
  count_t                    rel_total_sub;
  count_t    [NUM_PAIRS-1:0] share_r;
  count_t    [NUM_PAIRS-1:0] head_r;
  count_t    [NUM_POOLS-1:0] pool_r;
  count_t                    total_r;
  count_t                    desc_r;
  count_t                    head_sum_r;

  assign r1_req_r      = i_r1_req;
  assign r1_prio_cfg   = i_r1_prio_cfg;
  assign r1_pool       = r1_prio_cfg.pool;
  assign r1_adm        = i_r1_adm;
  assign r1_rel_base   = i_r1_rel_base;
  assign r1_rel_now    = i_r1_rel_now;
  assign d_valid_r     = i_d_valid;
  assign d_req_r       = i_d_req;
  assign d_pool_r      = i_d_pool;
  assign w_adds        = i_w_adds;
  assign w_charges     = i_w_charges;
  assign w_headroom_r  = i_w_headroom;
  assign w_cells_r     = i_w_cells;
  assign w_pair_r      = i_w_pair;
  assign w_pool_r      = i_w_pool;
  assign rel_shared    = i_rel_shared;
  assign rel_queue     = i_rel_queue;
  assign rel_headroom  = i_rel_headroom;
  assign rel_pair      = i_rel_pair;
  assign rel_pool_r    = i_rel_pool;
  assign rel_cells     = i_rel_cells;
  assign rel_share_sub = i_rel_share_sub;
  assign rel_head_sub  = i_rel_head_sub;
  assign rel_total_sub = i_rel_total_sub;
  assign share_r       = i_share;
  assign head_r        = i_head;
  assign pool_r        = i_pool;
  assign total_r       = i_total;
  assign desc_r        = i_desc;
  assign head_sum_r    = i_head_sum;

  // Lossless pools and the configured part of the lossless reserve
  logic [NUM_POOLS-1:0] pool_lossless;
  llr_t reserve_cfg;
  llr_t reserve_cfg_r;

  always_comb begin
    pool_lossless = '0;
    for (int prio = 0; prio < NUM_CLASSES; prio++) begin
      if (i_prio_cfg[prio].lossless) begin
        pool_lossless[i_prio_cfg[prio].pool] = 1'b1;
      end
    end
  end

  // We keep NUM_CELLS folded in, so D only adds this to the state part. The
  // terms are masked first and then summed, which synthesis builds as one
  // adder tree instead of a chain of conditional adds.
  llr_t [  NUM_POOLS-1:0] pool_term;
  llr_t [NUM_CLASSES-1:0] headroom_term;

  always_comb begin
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      pool_term[pool] = pool_lossless[pool] ? as_llr(i_pool_size[pool]) : '0;
    end
    for (int prio = 0; prio < NUM_CLASSES; prio++) begin
      headroom_term[prio] = i_prio_cfg[prio].lossless ?
          llr_t'(NUM_PORTS) * as_llr(i_prio_cfg[prio].headroom) : '0;
    end

    reserve_cfg = -CELLS_LLR;
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      reserve_cfg = reserve_cfg + pool_term[pool];
    end
    for (int prio = 0; prio < NUM_CLASSES; prio++) begin
      reserve_cfg = reserve_cfg + headroom_term[prio];
    end
  end

  always_ff @(posedge i_clk) begin
    reserve_cfg_r <= reserve_cfg;
  end

  assign o_reserve_cfg = reserve_cfg_r;

  // Settings of the request
  count_t r1_pool_size;
  pair_t  r1_pair;
  count_t r1_cells;

  assign r1_pool_size = i_pool_size[r1_pool];
  assign r1_pair = {r1_req_r.iport, r1_req_r.prio};
  assign r1_cells = count_t'(r1_req_r.cells);

  // R1: what last cycle's decision and this cycle's release change
  count_t r1_w_share;
  count_t r1_w_head;
  count_t r1_w_pool;
  count_t r1_w_total;
  count_t r1_rel_share;
  count_t r1_rel_head;
  count_t r1_rel_pool;

  assign r1_w_share = w_charges && !w_headroom_r && w_pair_r == r1_pair ? w_cells_r : '0;
  assign r1_w_head = w_charges && w_headroom_r && w_pair_r == r1_pair ? w_cells_r : '0;
  assign r1_w_pool = w_charges && !w_headroom_r && w_pool_r == r1_pool ? w_cells_r : '0;
  assign r1_w_total = w_charges ? w_cells_r : '0;
  assign r1_rel_share = rel_pair == r1_pair ? rel_share_sub : '0;
  assign r1_rel_head = rel_pair == r1_pair ? rel_head_sub : '0;
  assign r1_rel_pool = rel_pool_r == r1_pool ? rel_share_sub : '0;

  // R1: the decision now in D, whose outcome is known only at the next edge
  count_t prev_cells;
  logic   r1_prev_pair;
  logic   r1_prev_pool;
  logic   r1_prev_queue;

  assign prev_cells = count_t'(d_req_r.cells);
  assign r1_prev_pair = d_valid_r && {d_req_r.iport, d_req_r.prio} == r1_pair;
  assign r1_prev_pool = d_valid_r && d_pool_r == r1_pool;
  assign r1_prev_queue = d_valid_r && d_req_r.qid == r1_req_r.qid;

  // R1: margins, each one add after the selects
  margin_t r1_share;
  margin_t r1_head;
  margin_t r1_pool_held;
  margin_t r1_total;
  margin_t r1_desc;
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

  assign r1_share = as_margin(share_r[r1_pair]) + as_margin(r1_w_share) - as_margin(r1_rel_share);
  assign r1_head = as_margin(head_r[r1_pair]) + as_margin(r1_w_head) - as_margin(r1_rel_head);
  assign r1_pool_held = as_margin(pool_r[r1_pool]) + as_margin(r1_w_pool) - as_margin(r1_rel_pool);
  assign r1_total = as_margin(total_r) + as_margin(r1_w_total) - as_margin(rel_total_sub);
  assign r1_desc = as_margin(desc_r) + margin_t'(w_adds) - margin_t'(rel_queue);

  assign r1_total_m[0] = CELLS_MARGIN - as_margin(r1_cells) - r1_total;
  assign r1_desc_m[0] = CELLS_MARGIN - margin_t'(1) - r1_desc;
  assign r1_xoff_m[0] = as_margin(r1_prio_cfg.xoff) - as_margin(r1_cells) - r1_share;
  assign r1_pool_room_m[0] = as_margin(r1_pool_size) - as_margin(r1_cells) - r1_pool_held;
  assign r1_head_room_m[0] = as_margin(r1_prio_cfg.headroom) - as_margin(r1_cells) - r1_head;
  assign r1_pg_m[0] = as_margin(r1_prio_cfg.pg_limit) - as_margin(r1_cells) - r1_share;
  assign r1_free_m[0] = as_margin(r1_pool_size) - r1_pool_held;

  assign r1_total_m[1] = r1_total_m[0] - as_margin(prev_cells);
  assign r1_desc_m[1] = r1_desc_m[0] - margin_t'(1);
  assign r1_xoff_m[1] = r1_xoff_m[0] - as_margin(prev_cells);
  assign r1_pool_room_m[1] = r1_pool_room_m[0] - as_margin(prev_cells);
  assign r1_head_room_m[1] = r1_head_room_m[0] - as_margin(prev_cells);
  assign r1_pg_m[1] = r1_pg_m[0] - as_margin(prev_cells);
  assign r1_free_m[1] = r1_free_m[0] - as_margin(prev_cells);

  // Queue counts wrap at CNT_W bits, and their difference is exact because a
  // queue never holds more than NUM_CELLS.
  assign r1_queue_need[0] = r1_adm + r1_cells - r1_rel_base - r1_rel_now;
  assign r1_queue_need[1] = r1_queue_need[0] + prev_cells;
  assign r1_adm_pair[0] = r1_adm;
  assign r1_adm_pair[1] = r1_adm + prev_cells;
  assign r1_adm_plus[0] = r1_adm + r1_cells;
  assign r1_adm_plus[1] = r1_adm + r1_cells + prev_cells;

  // R1: state part of the descriptor reserve check, D - (lossless P) - (sum of H)
  llr_t r1_lossless_held;
  llr_t r1_w_llr;
  llr_t r1_rel_llr;
  llr_t r1_prev_llr;
  llr_pair_t r1_llr;

  always_comb begin
    r1_lossless_held = as_llr(head_sum_r);
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      if (pool_lossless[pool]) begin
        r1_lossless_held = r1_lossless_held + as_llr(pool_r[pool]);
      end
    end
  end

  always_comb begin
    r1_w_llr = '0;
    if (w_adds) begin
      r1_w_llr = llr_t'(1);
      if (w_charges && (w_headroom_r || pool_lossless[w_pool_r])) begin
        r1_w_llr = r1_w_llr - as_llr(w_cells_r);
      end
    end
  end

  always_comb begin
    r1_rel_llr = '0;
    if (rel_shared && (rel_headroom || pool_lossless[rel_pool_r])) begin
      r1_rel_llr = as_llr(rel_cells);
    end
    if (rel_queue) begin
      r1_rel_llr = r1_rel_llr - llr_t'(1);
    end
  end

  // A lossless request maps to a lossless pool, so headroom or not it takes
  // its cells out of the reserve.
  assign r1_prev_llr = llr_t'(1) - (pool_lossless[d_pool_r] ? as_llr(prev_cells) : '0);

  assign r1_llr[0] = as_llr(desc_r) - r1_lossless_held + r1_w_llr + r1_rel_llr;
  assign r1_llr[1] = r1_llr[0] + r1_prev_llr;

  assign o_total = r1_total_m;
  assign o_desc = r1_desc_m;
  assign o_xoff = r1_xoff_m;
  assign o_pool_room = r1_pool_room_m;
  assign o_head_room = r1_head_room_m;
  assign o_pg = r1_pg_m;
  assign o_free = r1_free_m;
  assign o_queue_need = r1_queue_need;
  assign o_adm = r1_adm_pair;
  assign o_adm_plus = r1_adm_plus;
  assign o_llr = r1_llr;
  assign o_prev_pair = r1_prev_pair;
  assign o_prev_pool = r1_prev_pool;
  assign o_prev_queue = r1_prev_queue;

  // Fields that the margins do not read
  logic unused_inputs;

  always_comb begin
    unused_inputs = ^{
      r1_prio_cfg.lossless,
      r1_prio_cfg.xon,
      r1_req_r.ecn_capable,
      r1_req_r.mcast,
      r1_req_r.copy_first,
      r1_req_r.copy_last,
      d_req_r.ecn_capable,
      d_req_r.mcast,
      d_req_r.copy_first,
      d_req_r.copy_last
    };
    for (int prio = 0; prio < NUM_CLASSES; prio++) begin
      unused_inputs ^= ^{i_prio_cfg[prio].pg_limit, i_prio_cfg[prio].xoff, i_prio_cfg[prio].xon};
    end
  end

endmodule
