// Maximum-rate buckets of the queues. Every charge, refresh and scrub of a
// shaped queue is one operation down a single pipeline. A charge within 31
// cycles of the queue's last operation, or on a full record, is hot and gets
// its refill from shifts and adds; any other operation goes through a
// multiply in 16-bit partial products first. The level stages cap and charge, and tell for each
// of the next 30 cycles whether the bucket is open, also after a second,
// foreseen charge, which lets the scheduler hold the class until the open
// cycle. A bucket closed beyond the soon window gets its open cycle from the
// reciprocal of its rate.
module gtm_queue_shaper
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    parameter int TIME_W = 32,
    parameter int SOON = 15,
    localparam int SOON_WAIT_W = $clog2(SOON + 1),
    localparam int NEXT_W = $clog2(2 * SOON + 1)
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [TIME_W-1:0] i_time,
    // Only the port overheads are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t              i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Bucket settings
    input  logic         i_set_valid,
    input  queue_shape_t i_set,
    output logic         o_set_ready,

    // Look-up of the picked queue, in its pick cycle
    input logic i_look_valid,
    input qid_t i_look_qid,

    // State of the looked-up queue, in its update cycle
    output logic o_shaped,
    output logic o_open,
    output logic o_soon,
    output logic [SOON_WAIT_W-1:0] o_open_wait,
    // Open cycle after the charge of this update, foreseen by the charge
    // before it, in cycles from the update
    output logic              o_next_valid,
    output logic [NEXT_W-1:0] o_next_wait,
    output logic o_hot,
    output logic o_busy,
    output logic o_defer,
    output logic o_reply_due,

    // Operation of the update: a charge of the packet taken, or a refresh
    input logic  i_op_valid,
    input logic  i_op_charge,
    input logic  i_op_reply,
    input logic  i_op_front,
    input len_t  i_op_len,
    input port_t i_op_port,

    // Queue back from the wheel on time, whose bucket is open
    input logic i_opened_valid,
    input qid_t i_opened_qid,

    // Refresh of a queue whose wait in the wheel was cut short
    input  logic i_refresh_valid,
    input  qid_t i_refresh_qid,
    output logic o_refresh_ready,

    // Picks held for the operations of our own
    output logic o_hold,

    // Replies: open within the soon window, or closed with the open cycle
    output logic              o_open_valid,
    output qid_t              o_open_qid,
    output logic              o_open_front,
    output logic              o_closed_valid,
    output qid_t              o_closed_qid,
    output logic [TIME_W-1:0] o_closed_time,
    output logic              o_closed_cut,

    output logic o_init_done
);

  localparam int QADDR_W = $clog2(NUM_QUEUES);
  localparam int FRAC_W = RATE_FRAC_W;
  // Level in LSB: whole bytes from about -2^14 to the largest burst
  localparam int LEVEL_W = 50;
  localparam int SUM_W = LEVEL_W + 1;
  // Refill products are saturated above any burst plus any debt
  localparam int PROD_W = 50;
  localparam int PROD_SAT_LOG2 = 49;
  localparam int DEBT_W = 44;
  // Operations of the last HIST cycles, and the cycles in which a result
  // tells whether the bucket is open
  localparam int HIST = 31;
  localparam int AGE_W = $clog2(HIST + 1);
  localparam int HOT_Y_AGE = 2;
  // Span of the open cycle foreseen for the next charge
  localparam int NEXT_SPAN = 2 * SOON;
  // Cycles after an operation in which its result tells exactly whether the
  // bucket is open, which covers the foreseen open cycles
  localparam int OPEN_SPAN = NEXT_SPAN;
  localparam int SPAN_W = $clog2(OPEN_SPAN + 1);
  // Length of packet whose charge the foresight assumes at most
  localparam int FORESEE_LEN = 64;
  // Cold stages. The refill multiply keeps its own three stages of 16-bit
  // partial products, because the shared multiplier would add three cycles
  // to every cold charge.
  localparam int COLD_LAST = 4;
  localparam int COLD_Y_AGE = COLD_LAST + 2;
  // A hot operation's closed reply comes this many cycles after its issue
  localparam int HOT_REPLY_AGE = 10;
  // Picks are held while a new setting passes the cold stages
  localparam int SET_HOLD = COLD_Y_AGE;
  localparam int SET_HOLD_W = $clog2(SET_HOLD + 1);
  // The scrubber visits one queue per 2^SCRUB_SHIFT cycles, two rounds in
  // 2^(TIME_W-3) cycles
  localparam int SCRUB_SHIFT = TIME_W - 4 - QADDR_W > 0 ? TIME_W - 4 - QADDR_W : 0;
  localparam int SCRUB_GAP_W = SCRUB_SHIFT > 0 ? SCRUB_SHIFT : 1;

  typedef logic [QADDR_W-1:0] qaddr_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [PROD_W-1:0] prod_t;
  typedef logic [SHAPER_CHARGE_W-1:0] charge_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [OPEN_SPAN:0] soon_t;
  typedef logic [NEXT_SPAN:0] next_t;

  typedef struct packed {
    logic              valid;
    logic [NEXT_W-1:0] cycle;
  } next_open_t;

  typedef struct packed {
    logic [RATE_W-1:0]         rate;
    logic [BURST_W-1:0]        burst;
    logic [SHAPER_RECIP_W-1:0] recip;
  } params_t;

  typedef struct packed {
    level_t level;
    time_t  when;
  } bucket_t;

  // A full record holds the burst after an operation that charged nothing,
  // so the next charge needs no refill
  typedef struct packed {
    bucket_t bucket;
    logic    full;
  } record_t;

  // Operation travelling down the pipeline
  typedef struct packed {
    logic   valid;
    logic   hot;
    logic   deferred;
    logic   early;
    logic   late;
    logic   front;
    qaddr_t qaddr;
    time_t  when;
  } op_t;

  typedef struct packed {
    logic   valid;
    qaddr_t qaddr;
    logic   hot;
    logic   deferred;
  } hist_t;

  // Level written in the cycle before, which a read of that cycle missed
  typedef struct packed {
    logic   valid;
    qaddr_t qaddr;
    time_t  when;
  } written_t;

  typedef enum logic [1:0] {
    HOLD_SCRUB,
    HOLD_REFRESH,
    HOLD_SET,
    HOLD_WAIT
  } hold_e;

  // Per-queue flags
  logic     [NUM_QUEUES-1:0] shaped_r;
  logic     [NUM_QUEUES-1:0] late_open_r;
  logic     [NUM_QUEUES-1:0] touched_r;

  // Holds and their operations
  logic                      hold_r;
  hold_e                     hold_kind_r;
  qaddr_t                    hold_qaddr_r;
  logic     [SET_HOLD_W-1:0] set_left_r;
  logic                      hold_start;
  hold_e                     hold_start_kind;
  logic                      hold_op_r;
  hold_e                     hold_op_kind_r;
  params_t                   set_params_r;
  logic                      refresh_req_r;
  qaddr_t                    refresh_qaddr_r;
  logic                      scrub_req_r;
  qaddr_t                    scrub_qaddr_r;
  qaddr_t                    scrub_idx_r;
  logic     [SCRUB_GAP_W-1:0] scrub_gap_r;
  logic                      scrub_visit;

  // Look-up
  logic                      read_en;
  qaddr_t                    read_addr;
  qaddr_t                    read_qaddr_r;
  logic                      look_valid_r;
  logic                      look_shaped_r;
  logic                      look_late_open_r;
  logic                      look_hit_r;
  age_t                      look_age_r;
  logic                      look_hist_hot_r;
  logic                      look_deferred_r;
  logic                      look_deferred;
  age_t                      look_y_age;
  logic                      look_hit;
  age_t                      look_age;
  logic                      look_hist_hot;
  hist_t                     hist_r      [1:HIST];
  soon_t                     soon_hist_r [1:OPEN_SPAN];
  logic                      gate_exact;
  soon_t                     gate_hist;
  soon_t                     gate_vec;
  logic     [SPAN_W-1:0]     gate_idx;

  // RAMs
  params_t                   params_rdata;
  record_t                   record_rdata;
  logic                      params_we;
  params_t                   params_wdata;
  record_t                   record_wdata;

  // Issue
  bucket_t                   base;
  params_t                   issue_params;
  level_t                    issue_level;
  time_t                     issue_elapsed;
  charge_t                   issue_charge;
  logic signed [SHAPER_CHARGE_W+1:0] charge_sum;
  op_t                       issue;
  logic                      issue_set;
  logic                      issue_cold;
  logic     [RATE_W+AGE_W-1:0] hot_prod;

  // Cold stages
  op_t                       c_op_r      [1:COLD_LAST];
  params_t                   c_params_r  [1:COLD_LAST];
  level_t                    c_level_r   [1:COLD_LAST];
  charge_t                   c_charge_r  [1:COLD_LAST];
  logic     [31:0]           c1_elapsed_r;
  logic     [31:0]           c2_pp_r     [4];
  logic     [32:0]           c3_mid_r;
  logic     [31:0]           c3_low_r;
  logic     [29:0]           c3_high_r;
  logic     [32:0]           c4_low_r;
  logic     [30:0]           c4_high_r;
  logic     [30:0]           c4_high_sum;
  prod_t                     cold_prod;

  // Level stages, and the slot of a deferred hot charge
  op_t                       x_op_r;
  logic                      defer_take;
  logic                      defer_valid_r;
  op_t                       defer_op_r;
  params_t                   defer_params_r;
  level_t                    defer_level_r;
  prod_t                     defer_prod_r;
  charge_t                   defer_charge_r;
  charge_t                   defer_foresee_r;
  params_t                   x_params_r;
  level_t                    x_level_r;
  prod_t                     x_prod_r;
  charge_t                   x_charge_r;
  charge_t                   x_foresee_r;
  sum_t                      x_key_next  [NEXT_SPAN+1];
  next_t                     y_next_sum_r;
  next_t                     y_next_burst_r;
  logic                      y_foresee_r;
  next_t                     y_next;
  next_open_t                y_next_open;
  next_open_t                next_hist_r [1:NEXT_SPAN];
  next_open_t                gate_next;
  charge_t                   issue_foresee;
  logic signed [SHAPER_CHARGE_W+1:0] foresee_sum;
  op_t                       y_op_r;
  logic     [BURST_W-1:0]    y_burst_r;
  logic [SHAPER_RECIP_W-1:0] y_recip_r;
  charge_t                   y_charge_r;
  sum_t                      y_sum_r;
  logic                      y_capped_r;
  soon_t                     y_open_sum_r;
  soon_t                     y_open_burst_r;
  sum_t                      x_sum;
  sum_t                      x_burst;
  sum_t                      x_key       [OPEN_SPAN+1];
  sum_t                      y_burst;
  sum_t                      y_charge;
  level_t                    y_level;
  soon_t                     y_soon;

  // Results
  op_t                       result_op_r;
  level_t                    result_level_r;
  logic                      result_full_r;
  logic                      result_far_r;
  logic     [DEBT_W-1:0]     result_debt_r;
  logic [SHAPER_RECIP_W-1:0] result_recip_r;
  written_t                  written_op_r;
  level_t                    written_level_r;

  // Open cycle of a closed bucket


  logic                      init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= 1'b1;
    end
  end

  assign o_init_done = init_done_r;

  // Holds. A setting holds the picks until its own operation has the new
  // level in the result stage, so no charge misses it. A scrub or a refresh
  // takes one held cycle for its read, and its operation issues in the next.
  always_comb begin
    hold_start = 1'b0;
    hold_start_kind = HOLD_SCRUB;
    if (set_left_r == '0 && !(hold_r && hold_kind_r == HOLD_SET)) begin
      if (i_set_valid) begin
        hold_start = 1'b1;
        hold_start_kind = HOLD_SET;
      end else if (refresh_req_r) begin
        hold_start = 1'b1;
        hold_start_kind = HOLD_REFRESH;
      end else if (scrub_req_r) begin
        hold_start = 1'b1;
        hold_start_kind = HOLD_SCRUB;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r     <= 1'b0;
      hold_kind_r <= HOLD_SCRUB;
      set_left_r <= '0;
      hold_op_r  <= 1'b0;
    end else begin
      hold_op_r <= hold_r && hold_kind_r != HOLD_WAIT;
      hold_op_kind_r <= hold_kind_r;
      if (set_left_r != '0) begin
        hold_r      <= 1'b1;
        hold_kind_r <= HOLD_WAIT;
        set_left_r  <= set_left_r - 1'b1;
      end else begin
        hold_r      <= hold_start;
        hold_kind_r <= hold_start_kind;
        if (hold_start && hold_start_kind == HOLD_SET) begin
          set_left_r <= SET_HOLD_W'(SET_HOLD - 1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_start) begin
      case (hold_start_kind)
        HOLD_SET: hold_qaddr_r <= qaddr_t'(i_set.qid);
        HOLD_REFRESH: hold_qaddr_r <= refresh_qaddr_r;
        default: hold_qaddr_r <= scrub_qaddr_r;
      endcase
    end
  end

  assign o_hold = hold_r;
  assign o_set_ready = hold_r && hold_kind_r == HOLD_SET;

  always_ff @(posedge i_clk) begin
    if (o_set_ready) begin
      set_params_r <= params_wdata;
    end
  end

  // Refresh requests, one at a time
  assign o_refresh_ready = !refresh_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refresh_req_r <= 1'b0;
    end else if (i_refresh_valid && o_refresh_ready) begin
      refresh_req_r <= 1'b1;
    end else if (hold_start && hold_start_kind == HOLD_REFRESH && set_left_r == '0) begin
      refresh_req_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_refresh_valid && o_refresh_ready) begin
      refresh_qaddr_r <= qaddr_t'(i_refresh_qid);
    end
  end

  // Scrubber. A queue with no operation since the last visit gets a
  // zero-length refresh, so no bucket goes two rounds without one.
  assign scrub_visit = !scrub_req_r && scrub_gap_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_req_r <= 1'b0;
      scrub_idx_r <= '0;
      scrub_gap_r <= '0;
    end else begin
      if (scrub_visit) begin
        scrub_req_r <= shaped_r[scrub_idx_r] && !touched_r[scrub_idx_r];
        scrub_idx_r <= scrub_idx_r == qaddr_t'(NUM_QUEUES - 1) ? '0 : scrub_idx_r + 1'b1;
        scrub_gap_r <= SCRUB_GAP_W'((2 ** SCRUB_SHIFT) - 1);
      end else begin
        if (scrub_gap_r != '0) begin
          scrub_gap_r <= scrub_gap_r - 1'b1;
        end
        if (hold_start && hold_start_kind == HOLD_SCRUB && set_left_r == '0) begin
          scrub_req_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (scrub_visit) begin
      scrub_qaddr_r <= scrub_idx_r;
    end
  end

  // Per-queue flags. The open flag of a setting holds until its operation
  // has its level.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shaped_r    <= '0;
      late_open_r <= '1;
      touched_r   <= '0;
    end else begin
      if (scrub_visit) begin
        touched_r[scrub_idx_r] <= 1'b0;
      end
      if (issue.valid) begin
        touched_r[issue.qaddr] <= 1'b1;
      end
      if (y_op_r.valid) begin
        late_open_r[y_op_r.qaddr] <= y_soon[OPEN_SPAN];
      end
      if (i_opened_valid) begin
        late_open_r[qaddr_t'(i_opened_qid)] <= 1'b1;
      end
      if (o_set_ready) begin
        shaped_r[hold_qaddr_r]    <= i_set.shaped;
        late_open_r[hold_qaddr_r] <= 1'b1;
      end
    end
  end

  // Look-up, in the pick cycle. The latest operation of the queue in the last
  // HIST cycles decides whether a charge can be hot, and, while its result is
  // fresh, whether the bucket is open.
  assign read_en = i_look_valid || hold_r;
  assign read_addr = hold_r ? hold_qaddr_r : qaddr_t'(i_look_qid);

  always_comb begin
    look_hit = 1'b0;
    look_age = '0;
    look_hist_hot = 1'b0;
    look_deferred = 1'b0;
    for (int age = HIST - 1; age >= 1; age--) begin
      if (hist_r[age].valid && hist_r[age].qaddr == qaddr_t'(i_look_qid)) begin
        look_hit = 1'b1;
        look_age = age_t'(age + 1);
        look_hist_hot = hist_r[age].hot;
        look_deferred = hist_r[age].deferred;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_valid_r <= 1'b0;
    end else begin
      look_valid_r <= i_look_valid && !hold_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_en) begin
      read_qaddr_r <= read_addr;
    end
    look_shaped_r    <= shaped_r[qaddr_t'(i_look_qid)];
    look_late_open_r <= late_open_r[qaddr_t'(i_look_qid)];
    look_hit_r       <= look_hit;
    look_age_r       <= look_age;
    look_hist_hot_r  <= look_hist_hot;
    look_deferred_r  <= look_deferred;
  end

  // Operations by age, and the open cycles of their results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int age = 1; age <= HIST; age++) begin
        hist_r[age] <= '0;
      end
    end else begin
      hist_r[1] <= '{
          valid: issue.valid,
          qaddr: issue.qaddr,
          hot: issue.hot,
          deferred: issue.hot && defer_take
      };
      for (int age = 2; age <= HIST; age++) begin
        hist_r[age] <= hist_r[age-1];
      end
    end
  end

  // Open cycles foreseen by hot charges, by age
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int age = 1; age <= NEXT_SPAN; age++) begin
        next_hist_r[age] <= '0;
      end
    end else begin
      for (int age = 2; age <= NEXT_SPAN; age++) begin
        next_hist_r[age] <= next_hist_r[age-1];
      end
      next_hist_r[1] <= '0;
      next_hist_r[HOT_Y_AGE+1] <= y_op_r.valid && y_op_r.hot && !y_op_r.deferred ? y_next_open
          : '0;
      next_hist_r[HOT_Y_AGE+2] <= y_op_r.valid && y_op_r.hot && y_op_r.deferred ? y_next_open
          : next_hist_r[HOT_Y_AGE+1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int age = 2; age <= OPEN_SPAN; age++) begin
      soon_hist_r[age] <= soon_hist_r[age-1];
    end
    soon_hist_r[1] <= '0;
    if (y_op_r.valid && y_op_r.hot) begin
      soon_hist_r[HOT_Y_AGE+1+int'(y_op_r.deferred)] <= y_soon;
    end
    if (y_op_r.valid && !y_op_r.hot) begin
      soon_hist_r[COLD_Y_AGE+1] <= y_soon;
    end
  end

  // State for the update. A result that is due in this cycle comes from the
  // level stage by bypass.
  // Soon cycles of a result already in the history, by its age
  always_comb begin
    gate_hist = '0;
    for (int age = HOT_Y_AGE + 1; age <= OPEN_SPAN; age++) begin
      if (look_age_r == age_t'(age)) begin
        gate_hist = soon_hist_r[age];
      end
    end
  end

  // A deferred hot charge reaches the level stage one cycle late
  assign look_y_age = look_deferred_r ? age_t'(HOT_Y_AGE + 1) : age_t'(HOT_Y_AGE);

  always_comb begin
    gate_exact = 1'b0;
    gate_vec = '0;
    gate_idx = look_age_r > age_t'(OPEN_SPAN) ? SPAN_W'(OPEN_SPAN) : SPAN_W'(look_age_r);
    if (look_hit_r && look_age_r <= age_t'(OPEN_SPAN)) begin
      if (look_hist_hot_r && look_age_r >= look_y_age) begin
        gate_exact = 1'b1;
        gate_vec = look_age_r == look_y_age ? y_soon : gate_hist;
      end else if (!look_hist_hot_r && look_age_r >= age_t'(COLD_Y_AGE)) begin
        gate_exact = 1'b1;
        gate_vec = look_age_r == age_t'(COLD_Y_AGE) ? y_soon : gate_hist;
      end
    end
  end

  assign o_shaped = look_shaped_r;
  assign o_open = !look_shaped_r || (gate_exact ? gate_vec[gate_idx] : look_late_open_r);
  assign o_soon = gate_exact && gate_vec[SOON];

  // Cycles from the update to the open cycle of a bucket that opens soon.
  // The open flags rise once and stay, so the first one set is the open
  // cycle.
  always_comb begin
    o_open_wait = '0;
    for (int cycles = SOON; cycles >= 1; cycles--) begin
      if (gate_vec[cycles] && SPAN_W'(cycles) > gate_idx) begin
        o_open_wait = SOON_WAIT_W'(cycles - int'(gate_idx));
      end
    end
  end
  // Foresight for the charge of this update, from the hot charge before it
  always_comb begin
    gate_next = '0;
    if (look_hit_r && look_hist_hot_r && look_age_r >= look_y_age
        && look_age_r <= age_t'(NEXT_SPAN)) begin
      gate_next = look_age_r == look_y_age ? y_next_open : next_hist_r[look_age_r];
    end
  end

  assign o_next_valid = gate_next.valid;
  assign o_next_wait = gate_next.cycle > NEXT_W'(look_age_r) ? gate_next.cycle - NEXT_W'(look_age_r)
      : '0;

  // A hot charge that finds the level stage taken, by a cold operation or a
  // deferred charge, waits one cycle in the deferred slot. When a cold
  // operation follows in the next cycle too, there is no room, and the
  // scheduler voids the charge.
  assign o_hot = look_hit_r ? (look_hist_hot_r ? look_age_r >= look_y_age
      : look_age_r >= age_t'(COLD_Y_AGE)) : record_rdata.full;
  assign o_defer = c_op_r[COLD_LAST].valid || defer_valid_r;
  assign o_busy = o_defer && c_op_r[COLD_LAST-1].valid;
  assign o_reply_due = look_hit_r && look_hist_hot_r
      && look_age_r < age_t'(HOT_REPLY_AGE + int'(look_deferred_r));

  // RAMs: settings, and level with the cycle it refers to
  assign params_we = o_set_ready;
  assign params_wdata = '{rate: i_set.rate, burst: i_set.burst, recip: i_set.recip};

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(params_t))
  ) u_params_ram (
      .i_clk  (i_clk),
      .i_re   (read_en),
      .i_raddr(read_addr),
      .o_rdata(params_rdata),
      .i_we   (params_we),
      .i_waddr(hold_qaddr_r),
      .i_wdata(params_wdata)
  );

  assign record_wdata = '{bucket: '{level: result_level_r, when: result_op_r.when}, full: result_full_r};

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(record_t))
  ) u_bucket_ram (
      .i_clk  (i_clk),
      .i_re   (read_en),
      .i_raddr(read_addr),
      .o_rdata(record_rdata),
      .i_we   (result_op_r.valid),
      .i_waddr(result_op_r.qaddr),
      .i_wdata(record_wdata)
  );

  // Issue. The read missed the results of the last three cycles, which are
  // forwarded, newest first.
  always_comb begin
    if (y_op_r.valid && y_op_r.qaddr == read_qaddr_r) begin
      base = '{level: y_level, when: y_op_r.when};
    end else if (result_op_r.valid && result_op_r.qaddr == read_qaddr_r) begin
      base = '{level: result_level_r, when: result_op_r.when};
    end else if (written_op_r.valid && written_op_r.qaddr == read_qaddr_r) begin
      base = '{level: written_level_r, when: written_op_r.when};
    end else begin
      base = record_rdata.bucket;
    end
  end

  assign charge_sum = $signed({2'b00, i_op_len})
      + (SHAPER_CHARGE_W + 2)'($signed(i_cfg.port[i_op_port].overhead));
  assign issue_set = hold_op_r && hold_op_kind_r == HOLD_SET;

  always_comb begin
    issue = '0;
    issue.qaddr = read_qaddr_r;
    issue.when = i_time;
    if (i_op_valid) begin
      issue.valid = 1'b1;
      issue.hot = i_op_charge && o_hot;
      issue.early = i_op_reply;
      issue.late = 1'b1;
      issue.front = i_op_front;
    end else if (hold_op_r) begin
      issue.valid = 1'b1;
      issue.early = hold_op_kind_r == HOLD_REFRESH;
      issue.late = hold_op_kind_r == HOLD_REFRESH;
    end
  end

  assign issue_cold = issue.valid && !issue.hot;
  assign issue_params = issue_set ? set_params_r : params_rdata;
  assign issue_level = issue_set ? level_t'({set_params_r.burst, FRAC_W'(0)}) : base.level;
  assign issue_elapsed = issue_set ? '0 : i_time - base.when;
  assign issue_charge = i_op_valid && i_op_charge && charge_sum > 0 ? charge_t'(charge_sum) : '0;

  // The next charge is foreseen as the smaller of this one and the charge of
  // a short packet, so that a longer next packet only makes the foreseen
  // open cycle early
  assign foresee_sum = (SHAPER_CHARGE_W + 2)'(FORESEE_LEN)
      + (SHAPER_CHARGE_W + 2)'($signed(i_cfg.port[i_op_port].overhead));
  assign issue_foresee = foresee_sum <= 0 ? '0
      : charge_t'(foresee_sum) < issue_charge ? charge_t'(foresee_sum) : issue_charge;

  // Hot refill: rate times at most 31 cycles, from five shifted copies. The
  // elapsed time of a hot charge is the age of the latest operation, known
  // from the look-up, which keeps the forwarded record off this path. A
  // full record has no age and gets no refill.
  always_comb begin
    hot_prod = '0;
    for (int bit_index = 0; bit_index < AGE_W; bit_index++) begin
      if (look_age_r[bit_index]) begin
        hot_prod = hot_prod + ((RATE_W + AGE_W)'(issue_params.rate) << bit_index);
      end
    end
  end

  // Cold stages: rate times elapsed in four 16-bit partial products
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= COLD_LAST; stage++) begin
        c_op_r[stage] <= '0;
      end
    end else begin
      c_op_r[1] <= issue_cold ? issue : '0;
      for (int stage = 2; stage <= COLD_LAST; stage++) begin
        c_op_r[stage] <= c_op_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    c_params_r[1] <= issue_params;
    c_level_r[1]  <= issue_level;
    c_charge_r[1] <= issue_charge;
    c1_elapsed_r  <= 32'(issue_elapsed);
    for (int stage = 2; stage <= COLD_LAST; stage++) begin
      c_params_r[stage] <= c_params_r[stage-1];
      c_level_r[stage]  <= c_level_r[stage-1];
      c_charge_r[stage] <= c_charge_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    c2_pp_r[0] <= 32'(c_params_r[1].rate[15:0]) * 32'(c1_elapsed_r[15:0]);
    c2_pp_r[1] <= 32'(c_params_r[1].rate[15:0]) * 32'(c1_elapsed_r[31:16]);
    c2_pp_r[2] <= 32'(c_params_r[1].rate[29:16]) * 32'(c1_elapsed_r[15:0]);
    c2_pp_r[3] <= 32'(c_params_r[1].rate[29:16]) * 32'(c1_elapsed_r[31:16]);
  end

  always_ff @(posedge i_clk) begin
    c3_mid_r  <= 33'(c2_pp_r[1]) + 33'(c2_pp_r[2]);
    c3_low_r  <= c2_pp_r[0];
    c3_high_r <= c2_pp_r[3][29:0];
  end

  always_ff @(posedge i_clk) begin
    c4_low_r  <= 33'(c3_low_r) + {1'b0, c3_mid_r[15:0], 16'h0000};
    c4_high_r <= 31'(c3_high_r) + 31'(c3_mid_r[32:16]);
  end

  assign c4_high_sum = c4_high_r + 31'(c4_low_r[32]);
  assign cold_prod = c4_high_sum >= 31'(2 ** (PROD_SAT_LOG2 - 32)) ? prod_t'(2 ** PROD_SAT_LOG2)
      : prod_t'({c4_high_sum[PROD_SAT_LOG2-33:0], c4_low_r[31:0]});

  // Level stages. The last cold stage goes first, then a deferred hot
  // charge, then the hot issue of this cycle.
  assign defer_take = o_defer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_op_r        <= '0;
      defer_valid_r <= 1'b0;
    end else begin
      if (c_op_r[COLD_LAST].valid) begin
        x_op_r <= c_op_r[COLD_LAST];
      end else if (defer_valid_r) begin
        x_op_r <= defer_op_r;
      end else begin
        x_op_r <= issue.hot ? issue : '0;
      end
      defer_valid_r <= issue.hot && defer_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue.hot && defer_take) begin
      defer_op_r          <= issue;
      defer_op_r.deferred <= 1'b1;
      defer_params_r      <= issue_params;
      defer_level_r       <= issue_level;
      defer_prod_r        <= prod_t'(hot_prod);
      defer_charge_r      <= issue_charge;
      defer_foresee_r     <= issue_foresee;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_op_r[COLD_LAST].valid) begin
      x_params_r  <= c_params_r[COLD_LAST];
      x_level_r   <= c_level_r[COLD_LAST];
      x_prod_r    <= cold_prod;
      x_charge_r  <= c_charge_r[COLD_LAST];
      x_foresee_r <= '0;
    end else if (defer_valid_r) begin
      x_params_r  <= defer_params_r;
      x_level_r   <= defer_level_r;
      x_prod_r    <= defer_prod_r;
      x_charge_r  <= defer_charge_r;
      x_foresee_r <= defer_foresee_r;
    end else begin
      x_params_r  <= issue_params;
      x_level_r   <= issue_level;
      x_prod_r    <= prod_t'(hot_prod);
      x_charge_r  <= issue_charge;
      x_foresee_r <= issue_foresee;
    end
  end

  // Refill, and whether the level after the charge is back to zero after
  // each of the next SOON cycles, with and without the cap. These compares
  // are done here, so that the next stage, which the scheduler sees by
  // bypass, only selects.
  assign x_sum = sum_t'(x_level_r) + sum_t'({1'b0, x_prod_r});
  assign x_burst = sum_t'({x_params_r.burst, FRAC_W'(0)});

  always_comb begin
    for (int cycles = 0; cycles <= OPEN_SPAN; cycles++) begin
      x_key[cycles] = sum_t'({x_charge_r, FRAC_W'(0)}) - sum_t'(x_params_r.rate) * sum_t'(cycles);
    end
  end

  // The same after a second, foreseen charge, which refill makes exact for
  // any cycle of that charge at or after this one's open cycle
  always_comb begin
    for (int cycles = 0; cycles <= NEXT_SPAN; cycles++) begin
      x_key_next[cycles] = sum_t'({x_charge_r, FRAC_W'(0)}) + sum_t'({x_foresee_r, FRAC_W'(0)})
          - sum_t'(x_params_r.rate) * sum_t'(cycles);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      y_op_r <= '0;
    end else begin
      y_op_r <= x_op_r;
    end
  end

  always_ff @(posedge i_clk) begin
    y_sum_r    <= x_sum;
    y_capped_r <= x_sum >= x_burst;
    y_burst_r  <= x_params_r.burst;
    y_recip_r  <= x_params_r.recip;
    y_charge_r <= x_charge_r;
    for (int cycles = 0; cycles <= OPEN_SPAN; cycles++) begin
      y_open_sum_r[cycles]   <= x_sum >= x_key[cycles];
      y_open_burst_r[cycles] <= x_burst >= x_key[cycles];
    end
    y_foresee_r <= x_foresee_r != '0;
    for (int cycles = 0; cycles <= NEXT_SPAN; cycles++) begin
      y_next_sum_r[cycles]   <= x_sum >= x_key_next[cycles];
      y_next_burst_r[cycles] <= x_burst >= x_key_next[cycles];
    end
  end

  assign y_next = y_capped_r ? y_next_burst_r : y_next_sum_r;

  always_comb begin
    y_next_open = '0;
    for (int cycles = NEXT_SPAN; cycles >= 0; cycles--) begin
      if (y_next[cycles]) begin
        y_next_open = '{valid: y_foresee_r, cycle: NEXT_W'(cycles)};
      end
    end
  end

  // Cap and charge
  assign y_burst = sum_t'({y_burst_r, FRAC_W'(0)});
  assign y_charge = sum_t'({y_charge_r, FRAC_W'(0)});
  assign y_level = y_capped_r ? level_t'(y_burst - y_charge) : level_t'(y_sum_r - y_charge);
  assign y_soon = y_capped_r ? y_open_burst_r : y_open_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_op_r  <= '0;
      written_op_r <= '0;
    end else begin
      result_op_r  <= y_op_r;
      written_op_r <= '{
          valid: result_op_r.valid,
          qaddr: result_op_r.qaddr,
          when: result_op_r.when
      };
    end
  end

  always_ff @(posedge i_clk) begin
    result_level_r  <= y_level;
    result_full_r   <= y_capped_r && y_charge_r == '0;
    result_far_r    <= !y_soon[SOON];
    result_debt_r   <= y_op_r.valid && !y_soon[SOON] ? DEBT_W'(-y_level) : '0;
    result_recip_r  <= y_recip_r;
    written_level_r <= result_level_r;
  end

  // Open reply
  assign o_open_valid = result_op_r.valid && result_op_r.early && !result_far_r;
  assign o_open_qid = qid_t'(result_op_r.qaddr);
  assign o_open_front = result_op_r.front;

  // The result stage is read for its replies only
  logic unused_result_kind;

  assign unused_result_kind = ^{result_op_r.hot, result_op_r.deferred};

  // Open cycle of a bucket closed beyond the soon window. Only such a
  // bucket has a debt, so the product always fits.
  gtm_queue_shaper_wait #(
      .TIME_W(TIME_W),
      .DEBT_W(DEBT_W)
  ) u_wait (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_time        (i_time),
      .i_valid       (result_op_r.valid && result_op_r.late && result_far_r),
      .i_qid         (qid_t'(result_op_r.qaddr)),
      .i_when        (result_op_r.when),
      .i_debt        (result_debt_r),
      .i_recip       (result_recip_r),
      .i_set_valid   (o_set_ready),
      .i_set_qid     (qid_t'(hold_qaddr_r)),
      .o_closed_valid(o_closed_valid),
      .o_closed_qid  (o_closed_qid),
      .o_closed_time (o_closed_time),
      .o_closed_cut  (o_closed_cut)
  );

`ifndef SYNTHESIS
  // Checks
  a_set_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid && !o_set_ready |=> i_set_valid && $stable(i_set));

  a_set_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid && i_set.shaped |-> i_set.rate >= RATE_W'(SHAPER_RATE_MIN) && i_set.burst != '0
      && int'(i_set.qid) < NUM_QUEUES);

  a_refresh_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_refresh_valid && !o_refresh_ready |=> i_refresh_valid && $stable(i_refresh_qid));

  a_look_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_look_valid |-> int'(i_look_qid) < NUM_QUEUES);

  a_no_look_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |-> !i_look_valid);

  a_op_of_shaped_look :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op_valid |-> look_valid_r && look_shaped_r && !hold_op_r);

  a_op_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op_valid && i_op_charge |-> i_op_len != '0 && i_op_len <= len_t'(MTU_BYTES));

  // A hot charge refers to the latest operation, whose result is in reach,
  // or to a full record
  a_hot_elapsed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue.valid && issue.hot |-> issue_elapsed == time_t'(look_age_r)
      || !look_hit_r && record_rdata.full && base.level == level_t'({issue_params.burst, FRAC_W'(0)}));

  a_hot_bypass_is_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      look_valid_r && look_hit_r && look_hist_hot_r && look_age_r == look_y_age
      |-> y_op_r.valid && y_op_r.hot && y_op_r.qaddr == read_qaddr_r);

  // A deferred charge always enters the level stage in the next cycle
  a_level_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(issue.hot && o_busy) && !(c_op_r[COLD_LAST].valid && defer_valid_r));

  a_level_capped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      y_op_r.valid |-> y_level <= level_t'({y_burst_r, FRAC_W'(0)}));

  a_debt_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      y_op_r.valid |-> y_level > -(level_t'(1) <<< (SHAPER_CHARGE_W + FRAC_W)));

  a_elapsed_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue.valid && !issue_set |-> !issue_elapsed[TIME_W-1]);

  a_opened_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_opened_valid |-> int'(i_opened_qid) < NUM_QUEUES);

  a_time_wide_enough :
  assert property (@(posedge i_clk) TIME_W >= 16 && TIME_W <= 32);
`endif

endmodule
