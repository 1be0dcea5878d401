// Bucket pipeline of the queue buckets. Every charge, refresh, scrub and
// setting of a shaped queue is one operation down this pipeline. A hot charge
// takes its refill from shifts and adds and enters the level stage at once,
// any other operation passes the cold stages of the refill multiply first.
// The level stage caps and charges, and the result stage writes the record
// back and replies for the queue.
module gtm_queue_shaper_bucket
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    parameter int TIME_W = 32,
    parameter int SOON = 15,
    parameter int COLD_LAST = 4,
    parameter int HIST = 31,
    localparam int QADDR_W = $clog2(NUM_QUEUES),
    localparam int OPEN_SPAN = 2 * SOON,
    localparam int NEXT_W = $clog2(2 * SOON + 1),
    localparam int AGE_W = $clog2(HIST + 1)
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [TIME_W-1:0] i_time,
    // Only the port overheads are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t              i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Read of the settings and the record, in the pick or held cycle
    input logic               i_read_en,
    input logic [QADDR_W-1:0] i_read_addr,

    // Setting written in the held cycle
    input logic                      i_set_we,
    input logic [       QADDR_W-1:0] i_set_qaddr,
    input logic [        RATE_W-1:0] i_set_rate,
    input logic [       BURST_W-1:0] i_set_burst,
    input logic [SHAPER_RECIP_W-1:0] i_set_recip,

    // Operation of our own after a held cycle
    input logic i_hold_op_valid,
    input logic i_hold_op_set,
    input logic i_hold_op_refresh,
    input logic [SHAPER_OP_COUNT_W-1:0] i_hold_op_count,

    // Operation of the update
    input logic  i_op_valid,
    input logic  i_op_charge,
    input logic  i_op_reply,
    input logic  i_op_late,
    input logic  i_op_front,
    input len_t  i_op_len,
    input port_t i_op_port,
    input logic [SHAPER_OP_COUNT_W-1:0] i_op_count,

    // Look-up of the update
    input  logic [AGE_W-1:0] i_look_age,
    input  logic             i_hot,
    output logic             o_record_full,
    output logic             o_record_reopen,
    output logic             o_record_reopen_far,
    output logic             o_defer,
    output logic             o_busy,

    // Issue of this cycle
    output logic               o_issue_valid,
    output logic [QADDR_W-1:0] o_issue_qaddr,
    output logic               o_issue_hot,

    // Result stage, seen by bypass
    output logic               o_y_valid,
    output logic               o_y_hot,
    output logic               o_y_deferred,
    output logic [QADDR_W-1:0] o_y_qaddr,
    output logic [OPEN_SPAN:0] o_y_soon,
    output logic               o_y_next_valid,
    output logic               o_y_next_far,
    output logic [ NEXT_W-1:0] o_y_next_cycle,

    // Replies
    output logic              o_open_valid,
    output qid_t              o_open_qid,
    output logic              o_open_front,
    output logic [SHAPER_OP_COUNT_W-1:0] o_open_count,
    output logic              o_open_later,
    output logic [TIME_W-1:0] o_open_time,
    output logic              o_closed_valid,
    output qid_t              o_closed_qid,
    output logic [SHAPER_OP_COUNT_W-1:0] o_closed_count,
    output logic [TIME_W-1:0] o_closed_time,
    output logic              o_closed_cut
);

  localparam int FRAC_W = RATE_FRAC_W;
  // Level in LSB: whole bytes from about -2^14 to the largest burst
  localparam int LEVEL_W = 50;
  localparam int SUM_W = LEVEL_W + 1;
  // Refill products are saturated above any burst plus any debt
  localparam int PROD_W = 50;
  localparam int PROD_SAT_LOG2 = 49;
  localparam int DEBT_W = 44;
  // Length of packet whose charge the foresight assumes at most
  localparam int FORESEE_LEN = 64;
  // Cycles from issue to the level stage's result, and from that result to
  // the first decision that its open reply can bring back
  localparam int HOT_Y_AGE = 2;
  localparam int COLD_Y_AGE = COLD_LAST + 2;
  localparam int REPLY_REACH = 6;
  // Level at the open cycle, below twice the largest rate
  localparam int OPEN_LEVEL_W = RATE_W + 2;

  typedef logic [QADDR_W-1:0] qaddr_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [PROD_W-1:0] prod_t;
  typedef logic [SHAPER_CHARGE_W-1:0] charge_t;
  typedef logic [OPEN_SPAN:0] soon_t;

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
    logic [SHAPER_OP_COUNT_W-1:0] count;
    time_t  when;
  } op_t;

  // Level of a closed bucket at its open cycle, kept while no newer record
  // is written
  typedef struct packed {
    logic [OPEN_LEVEL_W-1:0] level;
    time_t                   when;
    logic                    beyond;
  } reopen_t;

  // Level written in the cycle before, which a read of that cycle missed
  typedef struct packed {
    logic   valid;
    qaddr_t qaddr;
    time_t  when;
  } written_t;

  // RAMs
  qaddr_t                            read_qaddr_r;
  params_t                           set_params_r;
  params_t                           params_rdata;
  record_t                           record_rdata;
  params_t                           params_wdata;
  record_t                           record_wdata;
  logic        [     NUM_QUEUES-1:0] reopen_valid_r;
  logic                              reopen_read_r;
  reopen_t                           reopen_rdata;
  logic                              reopen_wvalid;
  // The queue number is wider than the address in the reduced build
  /* verilator lint_off UNUSEDSIGNAL */
  qid_t                              reopen_wqid;
  /* verilator lint_on UNUSEDSIGNAL */
  reopen_t                           reopen_wdata;
  logic        [TIME_W-AGE_W-1:0]    time_high_less;
  logic        [      AGE_W-1:0]     reopen_age;
  logic                              reopen_hot;
  logic        [      AGE_W-1:0]     hot_age;

  // Issue
  bucket_t                           base;
  params_t                           issue_params;
  level_t                            issue_level;
  level_t                            hot_level;
  time_t                             issue_elapsed;
  charge_t                           issue_charge;
  logic signed [SHAPER_CHARGE_W+1:0] charge_sum;
  op_t                               issue;
  logic                              issue_cold;
  logic        [   RATE_W+AGE_W-1:0] hot_prod;
  charge_t                           issue_foresee;
  logic signed [SHAPER_CHARGE_W+1:0] foresee_sum;

  // Cold stages
  op_t                               c_op_r          [1:COLD_LAST];
  params_t                           c_params_r      [1:COLD_LAST];
  level_t                            c_level_r       [1:COLD_LAST];
  charge_t                           c_charge_r      [1:COLD_LAST];
  charge_t                           c_foresee_r     [1:COLD_LAST];
  logic        [               31:0] c1_elapsed_r;
  prod_t                             cold_prod;

  // Level stages, and the slot of a deferred hot charge
  op_t                               x_op_r;
  logic                              defer_take;
  logic                              defer_valid_r;
  op_t                               defer_op_r;
  params_t                           defer_params_r;
  level_t                            defer_level_r;
  prod_t                             defer_prod_r;
  charge_t                           defer_charge_r;
  charge_t                           defer_foresee_r;
  params_t                           x_params_r;
  level_t                            x_level_r;
  prod_t                             x_prod_r;
  charge_t                           x_charge_r;
  charge_t                           x_foresee_r;
  sum_t                              x_sum;
  sum_t                              x_burst;
  op_t                               y_op_r;
  logic        [        BURST_W-1:0] y_burst_r;
  logic        [ SHAPER_RECIP_W-1:0] y_recip_r;
  charge_t                           y_charge_r;
  sum_t                              y_sum_r;
  logic                              y_capped_r;
  sum_t                              y_burst;
  sum_t                              y_charge;
  level_t                            y_level;
  soon_t                             y_soon;

  // Results
  op_t                               result_op_r;
  level_t                            result_level_r;
  logic                              result_full_r;
  logic                              result_far_r;
  logic                              result_later_r;
  time_t                             result_open_r;
  logic        [   $clog2(SOON+1)-1:0] y_open_wait;
  logic                              y_later;
  logic        [         DEBT_W-1:0] result_debt_r;
  logic        [ SHAPER_RECIP_W-1:0] result_recip_r;
  logic        [         RATE_W-1:0] y_rate_r;
  logic        [         RATE_W-1:0] result_rate_r;
  charge_t                           y_foresee_r;
  charge_t                           result_foresee_r;
  written_t                          written_op_r;
  level_t                            written_level_r;

  // RAMs: settings, and level with the cycle it refers to
  always_ff @(posedge i_clk) begin
    if (i_read_en) begin
      read_qaddr_r <= i_read_addr;
    end
  end

  assign params_wdata = '{rate: i_set_rate, burst: i_set_burst, recip: i_set_recip};

  always_ff @(posedge i_clk) begin
    if (i_set_we) begin
      set_params_r <= params_wdata;
    end
  end

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(params_t))
  ) u_params_ram (
      .i_clk  (i_clk),
      .i_re   (i_read_en),
      .i_raddr(i_read_addr),
      .o_rdata(params_rdata),
      .i_we   (i_set_we),
      .i_waddr(i_set_qaddr),
      .i_wdata(params_wdata)
  );

  assign record_wdata = '{
          bucket: '{level: result_level_r, when: result_op_r.when},
          full: result_full_r
      };

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(record_t))
  ) u_bucket_ram (
      .i_clk  (i_clk),
      .i_re   (i_read_en),
      .i_raddr(i_read_addr),
      .o_rdata(record_rdata),
      .i_we   (result_op_r.valid),
      .i_waddr(result_op_r.qaddr),
      .i_wdata(record_wdata)
  );

  assign o_record_full = record_rdata.full;

  // Levels at the open cycle. A record written after the level was worked
  // out makes it stale, so every write of a record clears its flag.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reopen_valid_r <= '0;
    end else begin
      if (reopen_wvalid) begin
        reopen_valid_r[qaddr_t'(reopen_wqid)] <= 1'b1;
      end
      if (result_op_r.valid) begin
        reopen_valid_r[result_op_r.qaddr] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_en) begin
      reopen_read_r <= reopen_valid_r[i_read_addr];
    end
  end

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(reopen_t))
  ) u_reopen_ram (
      .i_clk  (i_clk),
      .i_re   (i_read_en),
      .i_raddr(i_read_addr),
      .o_rdata(reopen_rdata),
      .i_we   (reopen_wvalid),
      .i_waddr(qaddr_t'(reopen_wqid)),
      .i_wdata(reopen_wdata)
  );

  // A charge at most HIST cycles after the open cycle takes the hot refill
  // from the level there. The time's high bits less one are worked out while
  // the RAM is read, so its data meets equality compares only.
  assign time_high_less = i_time[TIME_W-1:AGE_W] - 1'b1;

  assign reopen_hot = reopen_read_r && (reopen_rdata.when[AGE_W-1:0] <= i_time[AGE_W-1:0]
      ? reopen_rdata.when[TIME_W-1:AGE_W] == i_time[TIME_W-1:AGE_W]
      : reopen_rdata.when[TIME_W-1:AGE_W] == time_high_less);
  assign reopen_age = i_time[AGE_W-1:0] - reopen_rdata.when[AGE_W-1:0];
  assign o_record_reopen = reopen_hot;
  assign o_record_reopen_far = reopen_rdata.beyond;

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

  assign charge_sum = $signed(
      {2'b00, i_op_len}
  ) + (SHAPER_CHARGE_W + 2)'($signed(
      i_cfg.port[i_op_port].overhead
  ));

  always_comb begin
    issue = '0;
    issue.qaddr = read_qaddr_r;
    issue.when = i_time;
    if (i_op_valid) begin
      issue.valid = 1'b1;
      issue.hot   = i_op_charge && i_hot;
      issue.early = i_op_reply;
      issue.late  = i_op_late;
      issue.front = i_op_front;
      issue.count = i_op_count;
    end else if (i_hold_op_valid) begin
      issue.valid = 1'b1;
      issue.count = i_hold_op_count;
      issue.early = i_hold_op_refresh;
      issue.late  = i_hold_op_refresh;
    end
  end

  assign issue_cold = issue.valid && !issue.hot;
  assign issue_params = i_hold_op_set ? set_params_r : params_rdata;
  assign issue_level = i_hold_op_set ? level_t'({set_params_r.burst, FRAC_W'(0)}) : base.level;
  // A hot charge that missed the look-up takes the level at the open cycle
  assign hot_level = i_look_age == '0 && reopen_hot ? level_t'({1'b0, reopen_rdata.level})
      : base.level;
  assign issue_elapsed = i_hold_op_set ? '0 : i_time - base.when;
  assign issue_charge = i_op_valid && i_op_charge && charge_sum > 0 ? charge_t'(charge_sum) : '0;

  assign o_issue_valid = issue.valid;
  assign o_issue_qaddr = issue.qaddr;
  assign o_issue_hot = issue.hot;

  // The next charge is foreseen as the smaller of this one and the charge of
  // a short packet, so that a longer next packet only makes the foreseen
  // open cycle early
  assign foresee_sum = (SHAPER_CHARGE_W + 2)'(FORESEE_LEN) + (SHAPER_CHARGE_W + 2)'($signed(
      i_cfg.port[i_op_port].overhead
  ));
  assign issue_foresee = foresee_sum <= 0 ? '0
      : charge_t'(foresee_sum) < issue_charge ? charge_t'(foresee_sum) : issue_charge;

  // Hot refill: rate times at most 31 cycles, from five shifted copies. The
  // elapsed time of a hot charge is the age of the latest operation, known
  // from the look-up, which keeps the forwarded record off this path. A
  // full record has no age and gets no refill. A hot charge is never an
  // operation of our own, so its rate comes from the RAM without the mux of
  // a setting.
  assign hot_age = i_look_age == '0 && reopen_hot ? reopen_age : i_look_age;

  always_comb begin
    hot_prod = '0;
    for (int bit_index = 0; bit_index < AGE_W; bit_index++) begin
      if (hot_age[bit_index]) begin
        hot_prod = hot_prod + ((RATE_W + AGE_W)'(params_rdata.rate) << bit_index);
      end
    end
  end

  // Cold stages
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
    c_params_r[1]  <= issue_params;
    c_level_r[1]   <= issue_level;
    c_charge_r[1]  <= issue_charge;
    c_foresee_r[1] <= issue_foresee;
    c1_elapsed_r   <= 32'(issue_elapsed);
    for (int stage = 2; stage <= COLD_LAST; stage++) begin
      c_params_r[stage]  <= c_params_r[stage-1];
      c_level_r[stage]   <= c_level_r[stage-1];
      c_charge_r[stage]  <= c_charge_r[stage-1];
      c_foresee_r[stage] <= c_foresee_r[stage-1];
    end
  end

  gtm_queue_shaper_refill #(
      .PROD_W       (PROD_W),
      .PROD_SAT_LOG2(PROD_SAT_LOG2)
  ) u_refill (
      .i_clk    (i_clk),
      .i_rate   (c_params_r[1].rate),
      .i_elapsed(c1_elapsed_r),
      .o_prod   (cold_prod)
  );

  // Level stages. The last cold stage goes first, then a deferred hot
  // charge, then the hot issue of this cycle. A hot charge that finds the
  // level stage taken waits one cycle in the deferred slot. When a cold
  // operation follows in the next cycle too, there is no room, and the
  // scheduler voids the charge.
  assign o_defer = c_op_r[COLD_LAST].valid || defer_valid_r;
  assign o_busy = o_defer && c_op_r[COLD_LAST-1].valid;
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
      defer_level_r       <= hot_level;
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
      x_foresee_r <= c_foresee_r[COLD_LAST];
    end else if (defer_valid_r) begin
      x_params_r  <= defer_params_r;
      x_level_r   <= defer_level_r;
      x_prod_r    <= defer_prod_r;
      x_charge_r  <= defer_charge_r;
      x_foresee_r <= defer_foresee_r;
    end else begin
      x_params_r  <= issue_params;
      x_level_r   <= hot_level;
      x_prod_r    <= prod_t'(hot_prod);
      x_charge_r  <= issue_charge;
      x_foresee_r <= issue_foresee;
    end
  end

  // Refill, and the open flags of the next cycles
  assign x_sum   = sum_t'(x_level_r) + sum_t'({1'b0, x_prod_r});
  assign x_burst = sum_t'({x_params_r.burst, FRAC_W'(0)});

  gtm_queue_shaper_open #(
      .SOON (SOON),
      .SUM_W(SUM_W)
  ) u_open (
      .i_clk       (i_clk),
      .i_sum       (x_sum),
      .i_burst     (x_burst),
      .i_rate      (x_params_r.rate),
      .i_charge    (x_charge_r),
      .i_foresee   (x_foresee_r),
      .i_capped    (y_capped_r),
      .o_soon      (y_soon),
      .o_next_valid(o_y_next_valid),
      .o_next_far  (o_y_next_far),
      .o_next_cycle(o_y_next_cycle)
  );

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
    y_rate_r   <= x_params_r.rate;
    y_foresee_r <= x_foresee_r;
    y_charge_r <= x_charge_r;
  end

  // Cap and charge
  assign y_burst = sum_t'({y_burst_r, FRAC_W'(0)});
  assign y_charge = sum_t'({y_charge_r, FRAC_W'(0)});
  assign y_level = y_capped_r ? level_t'(y_burst - y_charge) : level_t'(y_sum_r - y_charge);

  assign o_y_valid = y_op_r.valid;
  assign o_y_hot = y_op_r.hot;
  assign o_y_deferred = y_op_r.deferred;
  assign o_y_qaddr = y_op_r.qaddr;
  assign o_y_soon = y_soon;

  // Open cycle of a bucket that opens within the soon window, and whether it
  // comes after the first decision that the open reply can bring back, five
  // cycles after the reply
  always_comb begin
    y_open_wait = '0;
    for (int cycles = SOON; cycles >= 0; cycles--) begin
      if (y_soon[cycles]) begin
        y_open_wait = $bits(y_open_wait)'(cycles);
      end
    end
  end

  assign y_later = !y_soon[(y_op_r.hot ? HOT_Y_AGE + int'(y_op_r.deferred) : COLD_Y_AGE) + REPLY_REACH];

  // Results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_op_r  <= '0;
      written_op_r <= '0;
    end else begin
      result_op_r <= y_op_r;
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
    result_later_r  <= y_later;
    result_open_r   <= y_op_r.when + time_t'(y_open_wait);
    result_debt_r   <= y_op_r.valid && !y_soon[SOON] ? DEBT_W'(-y_level) : '0;
    result_recip_r  <= y_recip_r;
    result_rate_r   <= y_rate_r;
    result_foresee_r <= y_foresee_r;
    written_level_r <= result_level_r;
  end

  // Open reply
  assign o_open_valid = result_op_r.valid && result_op_r.early && !result_far_r;
  assign o_open_qid   = qid_t'(result_op_r.qaddr);
  assign o_open_front = result_op_r.front;
  assign o_open_count = result_op_r.count;
  assign o_open_later = result_later_r;
  assign o_open_time  = result_open_r;

  // The result stage is read for its replies only
  logic unused_result_kind;

  assign unused_result_kind = ^{result_op_r.hot, result_op_r.deferred};

  // Open cycle of a bucket closed beyond the soon window. Only such a
  // bucket has a debt, so the product always fits.
  gtm_queue_shaper_wait #(
      .TIME_W      (TIME_W),
      .DEBT_W      (DEBT_W),
      .OPEN_LEVEL_W(OPEN_LEVEL_W)
  ) u_wait (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (result_op_r.valid && result_far_r),
      .i_late        (result_op_r.late),
      .i_qid         (qid_t'(result_op_r.qaddr)),
      .i_count       (result_op_r.count),
      .i_when        (result_op_r.when),
      .i_debt        (result_debt_r),
      .i_recip       (result_recip_r),
      .i_rate        (result_rate_r),
      .i_level       (OPEN_LEVEL_W'(result_level_r)),
      .i_foresee     (result_foresee_r),
      .i_written_valid(result_op_r.valid),
      .i_written_qid (qid_t'(result_op_r.qaddr)),
      .o_closed_valid(o_closed_valid),
      .o_closed_qid  (o_closed_qid),
      .o_closed_count(o_closed_count),
      .o_closed_time (o_closed_time),
      .o_closed_cut  (o_closed_cut),
      .o_reopen_valid(reopen_wvalid),
      .o_reopen_qid  (reopen_wqid),
      .o_reopen_level(reopen_wdata.level),
      .o_reopen_time (reopen_wdata.when),
      .o_reopen_far  (reopen_wdata.beyond)
  );

`ifndef SYNTHESIS
  // Checks

  // A hot charge takes its rate straight from the RAM
  a_hot_not_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> !i_hold_op_valid);

  // A deferred charge always enters the level stage in the next cycle
  a_level_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(issue.hot && o_busy) && !(c_op_r[COLD_LAST].valid && defer_valid_r));

  // A charge is made only from an open bucket: its level, refilled up to the
  // cycle of the decision, is zero or more. A charge of zero bytes changes
  // no level and cannot be told from a refresh here.
  a_charge_from_open_bucket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      y_op_r.valid && y_charge_r != '0 |-> y_sum_r >= sum_t'(0))
  else $error("queue %0d charged from a closed bucket", $sampled(y_op_r.qaddr));

  a_level_capped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      y_op_r.valid |-> y_level <= level_t'({y_burst_r, FRAC_W'(0)}));

  a_debt_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      y_op_r.valid |-> y_level > -(level_t'(1) <<< (SHAPER_CHARGE_W + FRAC_W)));

  a_elapsed_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue.valid && !i_hold_op_set |-> !issue_elapsed[TIME_W-1]);

  // The level at the open cycle refilled to now is the level of the record
  // refilled to now
  longint reopen_now;
  longint record_now;

  assign reopen_now = longint'(reopen_rdata.level)
      + longint'(params_rdata.rate) * longint'(reopen_age);
  assign record_now = longint'(base.level)
      + longint'(params_rdata.rate) * longint'(time_t'(i_time - base.when));

  a_reopen_level_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue.hot && i_look_age == '0 && reopen_hot |-> reopen_now == record_now
      && !reopen_rdata.level[OPEN_LEVEL_W-1])
  else $error("queue %0d: level at the open cycle %0d off the record's %0d", $sampled(read_qaddr_r),
      $sampled(reopen_now), $sampled(record_now));
`endif

endmodule
