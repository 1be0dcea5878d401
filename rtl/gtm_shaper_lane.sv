// One set of token buckets held in flip-flops (the class CIR buckets, the
// class EIR buckets or the port buckets). Charges only add to a per-bucket
// pending count and mark the bucket; a marked bucket later gets one pass
// through a shared pipeline that refills it by rate times elapsed cycles,
// caps it at the burst, takes the pending bytes and, if the level is negative,
// turns the debt into an open cycle through the reciprocal of the rate. We
// close a bucket as soon as its level is known negative and open it when the
// cycle counter reaches that open cycle. Settings and levels sit in RAMs, and
// a setting only marks its bucket fresh, so that its first pass starts full.
module gtm_shaper_lane
  import gtm_pkg::*;
#(
    parameter int NUM_BUCKETS = 128,
    parameter int TIME_W = 32,
    parameter bit UNSHAPED_OPEN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [TIME_W-1:0] i_time,

    // Charges, bytes already including the port overhead
    input logic                           i_charge_valid,
    input logic [$clog2(NUM_BUCKETS)-1:0] i_charge_idx,
    input logic [SHAPER_CHARGE_W-1:0]     i_charge_bytes,

    // Settings, reciprocal already computed
    input  logic                           i_set_valid,
    input  logic [$clog2(NUM_BUCKETS)-1:0] i_set_idx,
    input  logic                           i_set_shaped,
    input  logic [RATE_W-1:0]              i_set_rate,
    input  logic [BURST_W-1:0]             i_set_burst,
    input  logic [SHAPER_RECIP_W-1:0]      i_set_recip,
    output logic                           o_set_ready,

    // Register reads, held until answered
    input  logic                           i_read_valid,
    input  logic [$clog2(NUM_BUCKETS)-1:0] i_read_idx,
    input  shaper_field_e                  i_read_field,
    output logic                           o_read_ready,
    output logic [REG_DATA_W-1:0]          o_read_data,

    output logic [NUM_BUCKETS-1:0] o_open
);

  localparam int IDX_W = $clog2(NUM_BUCKETS);
  localparam int FRAC_W = RATE_FRAC_W;
  // Pending bytes of one bucket: charges of up to 28 decisions
  localparam int PEND_W = 18;
  // Whole bytes of a level, signed, from below -2^19 to the largest burst
  localparam int LEVEL_W = 27;
  localparam int SUM_W = LEVEL_W + 1;
  localparam int DEBT_W = 20;
  localparam int WAIT_W = 34;
  localparam int HORIZON_LOG2 = TIME_W - 2;
  localparam int SCRUB_SHIFT = TIME_W - 2 - IDX_W;
  localparam int PROD_SAT_LOG2 = LEVEL_W - 1 + FRAC_W;
  localparam int RECIP_SHIFT = 43;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [PEND_W-1:0] pend_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [FRAC_W-1:0] frac_t;

  // Operation travelling down the pipeline
  typedef struct packed {
    logic  valid;
    logic  read;
    logic  fresh;
    idx_t  idx;
    time_t when;
  } op_t;

  // Settings and the time of the bucket's last pass, one RAM word
  typedef struct packed {
    logic [RATE_W-1:0]         rate;
    logic [BURST_W-1:0]        burst;
    logic [SHAPER_RECIP_W-1:0] recip;
    time_t                     last;
  } setting_t;

  typedef struct packed {
    level_t level;
    frac_t  frac;
  } level_entry_t;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_SETTING,
    READ_ISSUE,
    READ_LEVEL
  } read_state_e;

  // Bucket state
  logic       [ NUM_BUCKETS-1:0] shaped_r;
  logic       [ NUM_BUCKETS-1:0] configured_r;
  logic       [ NUM_BUCKETS-1:0] fresh_r;
  pend_t                         pend_r      [NUM_BUCKETS];
  logic       [ NUM_BUCKETS-1:0] dirty_r;
  logic       [ NUM_BUCKETS-1:0] closed_r;
  logic       [ NUM_BUCKETS-1:0] timed_r;
  logic       [ NUM_BUCKETS-1:0] far_r;
  logic       [ NUM_BUCKETS-1:0] due_r;
  time_t                         open_time_r [NUM_BUCKETS];
  logic       [ NUM_BUCKETS-1:0] reached;

  // Setting and level RAMs
  logic                          setting_re;
  idx_t                          setting_raddr;
  setting_t                      setting_rdata;
  logic                          setting_we;
  idx_t                          setting_waddr;
  setting_t                      setting_wdata;
  level_entry_t                  level_rdata;
  level_entry_t                  level_wdata;
  logic                          level_forward_r;
  level_entry_t                  level_forward_data_r;

  // Issue
  logic       [ NUM_BUCKETS-1:0] request;
  logic       [ NUM_BUCKETS-1:0] recent;
  logic                          grant_valid;
  logic       [ NUM_BUCKETS-1:0] grant;
  idx_t                          grant_idx;

  // Refill stages
  op_t                           s1_r;
  op_t                           s2_r;
  op_t                           s3_r;
  op_t                           s4_r;
  op_t                           s5_r;
  op_t                           s6_r;
  op_t                           s7_r;
  op_t                           s8_r;
  op_t                           s9_r;
  op_t                           s10_r;
  logic       [      RATE_W-1:0] s2_rate_r;
  logic       [     BURST_W-1:0] s2_burst_r;
  logic       [SHAPER_RECIP_W-1:0] s2_recip_r;
  pend_t                         s2_pend_r;
  time_t                         s2_last_r;
  logic       [            31:0] s3_elapsed_r;
  logic       [      RATE_W-1:0] s3_rate_r;
  logic       [            31:0] s4_prod_r   [4];
  logic       [            32:0] s5_mid_r;
  logic       [            31:0] s5_low_r;
  logic       [            29:0] s5_high_r;
  logic       [            32:0] s6_low_r;
  logic       [            30:0] s6_high_r;
  level_t                        s7_prod_int_r;
  frac_t                         s7_prod_frac_r;
  level_t                        s7_level_r;
  frac_t                         s7_frac_r;
  sum_t                          s8_int_r;
  logic       [      FRAC_W:0]   s8_frac_r;
  sum_t                          s9_int_r;
  frac_t                         s9_frac_r;
  logic                          s10_over_r;
  level_t                        s10_below_r;
  level_t                        s10_capped_r;
  logic       [      DEBT_W-1:0] s10_debt_r;
  logic       [      DEBT_W-1:0] s10_debt_less_r;
  logic       [      DEBT_W-1:0] s10_capped_debt_r;
  frac_t                         s10_frac_neg_r;
  frac_t                         s10_frac_r;
  // Per-stage operands that only ride along
  logic       [     BURST_W-1:0] burst_pipe_r [3:10];
  logic       [SHAPER_RECIP_W-1:0] recip_pipe_r [3:10];
  pend_t                         pend_pipe_r  [3:9];

  // Result of the refill
  level_t                        new_level;
  frac_t                         new_frac;
  logic                          new_closed;
  logic       [DEBT_W+FRAC_W-1:0] debt;
  logic                          wb_level;

  // Open cycle stages
  op_t                           w_r         [1:7];
  logic       [SHAPER_RECIP_W-1:0] w1_recip_r;
  logic       [DEBT_W+FRAC_W-1:0] w1_debt_r;
  logic       [            31:0] w2_prod_r   [6];
  logic       [            31:0] w3_a_r;
  logic       [            32:0] w3_b_r;
  logic       [            32:0] w3_c_r;
  logic       [            31:0] w3_e_r;
  logic       [            32:0] w4_low_r;
  logic       [            33:0] w4_mid_r;
  logic       [            31:0] w4_e_r;
  logic       [            16:0] w5_mid_low_r;
  logic       [            34:0] w5_mid_high_r;
  logic                          w5_sticky_r;
  logic       [      WAIT_W-1:0] w6_wait_r;
  logic                          w6_sticky_r;
  logic       [      WAIT_W-1:0] w7_wait_r;
  logic       [         7:1]     w_kill;
  time_t                         open_time;
  time_t                         w7_since_r;
  logic                          open_due;
  logic                          open_far;
  logic                          wb_open;

  // Settings
  logic                          set_inflight;
  logic                          set_waiting;
  logic                          set_apply;

  // Scrubber
  idx_t                          scrub_idx_r;
  logic                          scrub_tick;

  // Reads
  read_state_e                   read_state_r;
  logic                          read_start;
  logic                          read_level;
  logic                          read_setting;
  logic                          read_shaped_r;
  logic                          read_configured_r;
  logic                          read_answer;
  logic       [  REG_DATA_W-1:0] read_data;

  // Open cycle reached, looked at from registered state only. An open cycle
  // lies ahead when written, unless it is marked due, so an equal compare
  // finds it.
  for (genvar bucket = 0; bucket < NUM_BUCKETS; bucket++) begin : g_reached
    assign reached[bucket] = closed_r[bucket] && timed_r[bucket]
        && (due_r[bucket] || i_time == open_time_r[bucket]);
  end

  // Issue. A bucket is issued again only four cycles after its last issue, so
  // that the level read of the later pass sees the write-back of the earlier.
  always_comb begin
    recent = '0;
    if (s1_r.valid) recent[s1_r.idx] = 1'b1;
    if (s2_r.valid) recent[s2_r.idx] = 1'b1;
    if (s3_r.valid) recent[s3_r.idx] = 1'b1;
    request = dirty_r & shaped_r & ~recent;
    if (i_set_valid) begin
      request[i_set_idx] = 1'b0;
    end
    // A register read of a rate or burst takes the setting RAM's read port
    // for a cycle, and a setting held up by a first stage takes its write
    // port in the next
    if (read_setting || set_waiting && s1_r.valid) begin
      request = '0;
    end
  end

  gtm_rr_arb #(
      .N(NUM_BUCKETS)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (request),
      .i_advance  (grant_valid),
      .o_valid    (grant_valid),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  // A setting applies in a cycle with no pass of its bucket anywhere and no
  // issue of it, so nothing in flight writes the bucket afterwards.
  always_comb begin
    set_inflight = 1'b0;
    if (s1_r.valid && s1_r.idx == i_set_idx) set_inflight = 1'b1;
    if (s2_r.valid && s2_r.idx == i_set_idx) set_inflight = 1'b1;
    if (s3_r.valid && s3_r.idx == i_set_idx) set_inflight = 1'b1;
    if (s4_r.valid && s4_r.idx == i_set_idx) set_inflight = 1'b1;
    if (s5_r.valid && s5_r.idx == i_set_idx) set_inflight = 1'b1;
    if (s6_r.valid && s6_r.idx == i_set_idx) set_inflight = 1'b1;
    if (s7_r.valid && s7_r.idx == i_set_idx) set_inflight = 1'b1;
    if (s8_r.valid && s8_r.idx == i_set_idx) set_inflight = 1'b1;
    if (s9_r.valid && s9_r.idx == i_set_idx) set_inflight = 1'b1;
    if (s10_r.valid && s10_r.idx == i_set_idx) set_inflight = 1'b1;
    for (int stage = 1; stage <= 7; stage++) begin
      if (w_r[stage].valid && w_r[stage].idx == i_set_idx) set_inflight = 1'b1;
    end
  end

  assign set_waiting = i_set_valid && !set_inflight;
  assign set_apply = set_waiting && !s1_r.valid;
  assign o_set_ready = set_apply;

  // Scrubber, one bucket every 2^(TIME_W-2) / NUM_BUCKETS cycles
  if (SCRUB_SHIFT > 0) begin : g_scrub_slow
    assign scrub_tick = i_time[SCRUB_SHIFT-1:0] == '0;
  end else begin : g_scrub_every
    assign scrub_tick = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_idx_r <= '0;
    end else if (scrub_tick) begin
      scrub_idx_r <= scrub_idx_r == idx_t'(NUM_BUCKETS - 1) ? '0 : scrub_idx_r + 1'b1;
    end
  end

  // Issue and first stage. The pending bytes are taken here, and the time of
  // this cycle becomes the bucket's refill reference.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r <= '0;
    end else begin
      s1_r <= '{
          valid: grant_valid,
          read: read_state_r == READ_ISSUE && grant_idx == i_read_idx,
          fresh: |(grant & fresh_r),
          idx: grant_idx,
          when: '0
      };
    end
  end

  // Settings, read at the issue and by register reads. The first stage
  // writes the word back with the time of its pass, and a setting writes it
  // in a cycle with no first stage.
  assign setting_re = grant_valid || read_setting;
  assign setting_raddr = read_setting ? i_read_idx : grant_idx;
  assign setting_we = set_apply || s1_r.valid;

  always_comb begin
    if (set_apply) begin
      setting_waddr = i_set_idx;
      setting_wdata = '{rate: i_set_rate, burst: i_set_burst, recip: i_set_recip, last: i_time};
    end else begin
      setting_waddr = s1_r.idx;
      setting_wdata = setting_rdata;
      setting_wdata.last = i_time;
    end
  end

  gtm_ram_1r1w #(
      .DEPTH(NUM_BUCKETS),
      .WIDTH($bits(setting_t))
  ) u_setting_ram (
      .i_clk  (i_clk),
      .i_re   (setting_re),
      .i_raddr(setting_raddr),
      .o_rdata(setting_rdata),
      .i_we   (setting_we),
      .i_waddr(setting_waddr),
      .i_wdata(setting_wdata)
  );

  always_ff @(posedge i_clk) begin
    s2_r <= s1_r;
    s2_r.when <= i_time;
    s2_rate_r <= setting_rdata.rate;
    s2_burst_r <= setting_rdata.burst;
    s2_recip_r <= setting_rdata.recip;
    s2_pend_r <= pend_r[s1_r.idx];
    s2_last_r <= setting_rdata.last;
    if (!i_rst_n) begin
      s2_r.valid <= 1'b0;
    end
  end

  // Elapsed cycles since the last pass, modulo the counter width. A fresh
  // bucket has no last pass and starts full, so it takes no refill.
  time_t s2_elapsed;
  assign s2_elapsed = s2_r.fresh ? '0 : s2_r.when - s2_last_r;

  always_ff @(posedge i_clk) begin
    s3_r <= s2_r;
    s3_elapsed_r <= 32'(s2_elapsed);
    s3_rate_r <= s2_rate_r;
    if (!i_rst_n) begin
      s3_r.valid <= 1'b0;
    end
  end

  // Rate times elapsed in four 16-bit partial products
  always_ff @(posedge i_clk) begin
    s4_r <= s3_r;
    s4_prod_r[0] <= 32'(s3_rate_r[15:0]) * 32'(s3_elapsed_r[15:0]);
    s4_prod_r[1] <= 32'(s3_rate_r[15:0]) * 32'(s3_elapsed_r[31:16]);
    s4_prod_r[2] <= 32'(s3_rate_r[29:16]) * 32'(s3_elapsed_r[15:0]);
    s4_prod_r[3] <= 32'(s3_rate_r[29:16]) * 32'(s3_elapsed_r[31:16]);
    if (!i_rst_n) begin
      s4_r.valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    s5_r <= s4_r;
    s5_mid_r <= 33'(s4_prod_r[1]) + 33'(s4_prod_r[2]);
    s5_low_r <= s4_prod_r[0];
    s5_high_r <= s4_prod_r[3][29:0];
    if (!i_rst_n) begin
      s5_r.valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    s6_r <= s5_r;
    s6_low_r <= 33'(s5_low_r) + {1'b0, s5_mid_r[15:0], 16'h0000};
    s6_high_r <= 31'(s5_high_r) + 31'(s5_mid_r[32:16]);
    if (!i_rst_n) begin
      s6_r.valid <= 1'b0;
    end
  end

  // Level, read a stage ahead. A write-back in the read cycle is missed by the
  // RAM and kept here instead.
  assign level_wdata = '{level: new_level, frac: new_frac};

  gtm_ram_1r1w #(
      .DEPTH(NUM_BUCKETS),
      .WIDTH($bits(level_entry_t))
  ) u_level_ram (
      .i_clk  (i_clk),
      .i_re   (s5_r.valid),
      .i_raddr(s5_r.idx),
      .o_rdata(level_rdata),
      .i_we   (wb_level),
      .i_waddr(s10_r.idx),
      .i_wdata(level_wdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_forward_r <= 1'b0;
    end else begin
      level_forward_r <= wb_level && s10_r.idx == s5_r.idx;
    end
    level_forward_data_r <= level_wdata;
  end

  // Product with its carry, saturated above any level. The level of a fresh
  // bucket is its burst, and the write-back of this cycle is forwarded.
  logic [30:0] s6_high_sum;
  logic        s6_saturate;
  assign s6_high_sum = s6_high_r + 31'(s6_low_r[32]);
  assign s6_saturate = s6_high_sum >= 31'(2 ** (PROD_SAT_LOG2 - 32));

  always_ff @(posedge i_clk) begin
    s7_r <= s6_r;
    if (s6_saturate) begin
      s7_prod_int_r  <= level_t'(2 ** (LEVEL_W - 1) - 1);
      s7_prod_frac_r <= '0;
    end else begin
      s7_prod_int_r  <= level_t'({s6_high_sum[PROD_SAT_LOG2-33:0], s6_low_r[31:FRAC_W]});
      s7_prod_frac_r <= s6_low_r[FRAC_W-1:0];
    end
    if (s6_r.fresh) begin
      s7_level_r <= level_t'({1'b0, burst_pipe_r[6]});
      s7_frac_r  <= '0;
    end else if (wb_level && s10_r.idx == s6_r.idx) begin
      s7_level_r <= new_level;
      s7_frac_r  <= new_frac;
    end else if (level_forward_r) begin
      s7_level_r <= level_forward_data_r.level;
      s7_frac_r  <= level_forward_data_r.frac;
    end else begin
      s7_level_r <= level_rdata.level;
      s7_frac_r  <= level_rdata.frac;
    end
    if (!i_rst_n) begin
      s7_r.valid <= 1'b0;
    end
  end

  // Refill: fraction and whole bytes side by side, then the carry
  always_ff @(posedge i_clk) begin
    s8_r <= s7_r;
    s8_frac_r <= {1'b0, s7_frac_r} + {1'b0, s7_prod_frac_r};
    s8_int_r <= sum_t'(s7_level_r) + sum_t'(s7_prod_int_r);
    if (!i_rst_n) begin
      s8_r.valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    s9_r <= s8_r;
    s9_int_r <= s8_int_r + sum_t'(s8_frac_r[FRAC_W]);
    s9_frac_r <= s8_frac_r[FRAC_W-1:0];
    if (!i_rst_n) begin
      s9_r.valid <= 1'b0;
    end
  end

  // Cap and charge. Both outcomes and their negations are formed in
  // parallel, so the next stage only selects.
  sum_t s9_burst;
  sum_t s9_pend;
  assign s9_burst = sum_t'({1'b0, burst_pipe_r[9]});
  assign s9_pend  = sum_t'({1'b0, pend_pipe_r[9]});

  always_ff @(posedge i_clk) begin
    s10_r <= s9_r;
    s10_over_r <= s9_int_r >= s9_burst;
    s10_below_r <= level_t'(s9_int_r - s9_pend);
    s10_capped_r <= level_t'(s9_burst - s9_pend);
    s10_debt_r <= DEBT_W'(s9_pend - s9_int_r);
    s10_debt_less_r <= DEBT_W'(s9_pend + ~s9_int_r);
    s10_capped_debt_r <= DEBT_W'(s9_pend - s9_burst);
    s10_frac_neg_r <= -s9_frac_r;
    s10_frac_r <= s9_frac_r;
    if (!i_rst_n) begin
      s10_r.valid <= 1'b0;
    end
  end

  // New level and, when negative, the debt in LSB
  always_comb begin
    if (s10_over_r) begin
      new_level = s10_capped_r;
      new_frac  = '0;
      debt      = {s10_capped_debt_r, frac_t'(0)};
    end else begin
      new_level = s10_below_r;
      new_frac  = s10_frac_r;
      if (s10_frac_r == '0) begin
        debt = {s10_debt_r, frac_t'(0)};
      end else begin
        debt = {s10_debt_less_r, s10_frac_neg_r};
      end
    end
  end

  assign new_closed = new_level < 0;
  assign wb_level = s10_r.valid;

  // Open cycle: debt times the reciprocal in six 16-bit partial products,
  // rounded up, so a bucket never opens early.
  always_comb begin
    for (int stage = 1; stage <= 7; stage++) begin
      w_kill[stage] = wb_level && w_r[stage].valid && w_r[stage].idx == s10_r.idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= 7; stage++) begin
        w_r[stage] <= '0;
      end
    end else begin
      w_r[1] <= s10_r;
      w_r[1].valid <= wb_level && new_closed;
      for (int stage = 2; stage <= 7; stage++) begin
        w_r[stage] <= w_r[stage-1];
        w_r[stage].valid <= w_r[stage-1].valid && !w_kill[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    w1_debt_r  <= debt;
    w1_recip_r <= recip_pipe_r[10];
  end

  always_ff @(posedge i_clk) begin
    w2_prod_r[0] <= 32'(w1_debt_r[15:0]) * 32'(w1_recip_r[15:0]);
    w2_prod_r[1] <= 32'(w1_debt_r[15:0]) * 32'(w1_recip_r[31:16]);
    w2_prod_r[2] <= 32'(w1_debt_r[31:16]) * 32'(w1_recip_r[15:0]);
    w2_prod_r[3] <= 32'(w1_debt_r[31:16]) * 32'(w1_recip_r[31:16]);
    w2_prod_r[4] <= 32'(w1_debt_r[43:32]) * 32'(w1_recip_r[15:0]);
    w2_prod_r[5] <= 32'(w1_debt_r[43:32]) * 32'(w1_recip_r[31:16]);
  end

  // Weights 0, 16, 32 and 48
  always_ff @(posedge i_clk) begin
    w3_a_r <= w2_prod_r[0];
    w3_b_r <= 33'(w2_prod_r[1]) + 33'(w2_prod_r[2]);
    w3_c_r <= 33'(w2_prod_r[3]) + 33'(w2_prod_r[4]);
    w3_e_r <= w2_prod_r[5];
  end

  always_ff @(posedge i_clk) begin
    w4_low_r <= 33'(w3_a_r) + {1'b0, w3_b_r[15:0], 16'h0000};
    w4_mid_r <= 34'(w3_c_r) + 34'(w3_b_r[32:16]);
    w4_e_r   <= w3_e_r;
  end

  // Bits 32 and up of the product, split at bit 48
  always_ff @(posedge i_clk) begin
    w5_mid_low_r  <= 17'(w4_mid_r[15:0]) + 17'(w4_low_r[32]);
    w5_mid_high_r <= 35'(w4_mid_r[33:16]) + 35'(w4_e_r);
    w5_sticky_r   <= w4_low_r[31:0] != '0;
  end

  // Shift right by 43 and round up
  logic [50:0] w5_high;
  assign w5_high = {w5_mid_high_r + 35'(w5_mid_low_r[16]), w5_mid_low_r[15:0]};

  always_ff @(posedge i_clk) begin
    w6_wait_r   <= WAIT_W'(w5_high[50:RECIP_SHIFT-32]);
    w6_sticky_r <= w5_sticky_r || w5_high[RECIP_SHIFT-33:0] != '0;
  end

  always_ff @(posedge i_clk) begin
    w7_wait_r <= w6_wait_r + WAIT_W'(w6_sticky_r);
  end

  // A wait beyond the horizon is cut to it, and the bucket is refreshed there
  assign open_far = w7_wait_r >= WAIT_W'(2 ** HORIZON_LOG2);
  assign open_time = open_far ? w_r[7].when + time_t'(2 ** HORIZON_LOG2)
      : w_r[7].when + time_t'(w7_wait_r);
  assign wb_open = w_r[7].valid && !w_kill[7];

  // Due already in the cycle after the write-back: the wait is no longer than
  // the cycles since the pass's time
  always_ff @(posedge i_clk) begin
    w7_since_r <= i_time + time_t'(2) - w_r[6].when;
  end

  assign open_due = !open_far && w7_wait_r <= WAIT_W'(w7_since_r);

  // Bucket state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shaped_r     <= '0;
      configured_r <= '0;
      fresh_r      <= '0;
      dirty_r      <= '0;
      closed_r     <= '0;
      timed_r      <= '0;
      far_r        <= '0;
      due_r        <= '0;
      for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        pend_r[bucket] <= '0;
      end
    end else begin
      // Marks: charges, scrubs, level reads and far open cycles
      for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        if (grant_valid && grant[bucket]) begin
          dirty_r[bucket] <= 1'b0;
          fresh_r[bucket] <= 1'b0;
        end
        if (reached[bucket]) begin
          timed_r[bucket] <= 1'b0;
          if (far_r[bucket]) begin
            dirty_r[bucket] <= 1'b1;
          end else begin
            closed_r[bucket] <= 1'b0;
          end
        end
      end
      if (scrub_tick && shaped_r[scrub_idx_r]) begin
        dirty_r[scrub_idx_r] <= 1'b1;
      end
      if (read_start && read_level) begin
        dirty_r[i_read_idx] <= 1'b1;
      end

      // Pending bytes, taken by the first stage
      if (s1_r.valid) begin
        pend_r[s1_r.idx] <= '0;
      end
      if (i_charge_valid && shaped_r[i_charge_idx]) begin
        dirty_r[i_charge_idx] <= 1'b1;
        pend_r[i_charge_idx] <= (s1_r.valid && s1_r.idx == i_charge_idx ? '0
            : pend_r[i_charge_idx]) + pend_t'(i_charge_bytes);
      end

      // Write-backs, the open cycle of an older pass first
      if (wb_open) begin
        timed_r[w_r[7].idx] <= 1'b1;
        far_r[w_r[7].idx]   <= open_far;
        due_r[w_r[7].idx]   <= open_due;
      end
      if (wb_level) begin
        closed_r[s10_r.idx] <= new_closed;
        timed_r[s10_r.idx]  <= 1'b0;
      end

      if (set_apply) begin
        shaped_r[i_set_idx]     <= i_set_shaped;
        configured_r[i_set_idx] <= 1'b1;
        fresh_r[i_set_idx]      <= 1'b1;
        dirty_r[i_set_idx]      <= 1'b0;
        closed_r[i_set_idx]     <= 1'b0;
        timed_r[i_set_idx]      <= 1'b0;
        pend_r[i_set_idx]       <= '0;
      end
    end
  end

  // Open cycles, written by passes only
  always_ff @(posedge i_clk) begin
    if (wb_open) begin
      open_time_r[w_r[7].idx] <= open_time;
    end
  end

  // Operands that ride along
  always_ff @(posedge i_clk) begin
    burst_pipe_r[3] <= s2_burst_r;
    recip_pipe_r[3] <= s2_recip_r;
    pend_pipe_r[3]  <= s2_pend_r;
    for (int stage = 4; stage <= 9; stage++) begin
      pend_pipe_r[stage] <= pend_pipe_r[stage-1];
    end
    for (int stage = 4; stage <= 10; stage++) begin
      burst_pipe_r[stage] <= burst_pipe_r[stage-1];
      recip_pipe_r[stage] <= recip_pipe_r[stage-1];
    end
  end

  // Open flags for the pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_open <= UNSHAPED_OPEN ? '1 : '0;
    end else begin
      for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        o_open[bucket] <= shaped_r[bucket] ? !closed_r[bucket] : UNSHAPED_OPEN;
      end
    end
  end

  // Register reads. Rate and burst answer from the setting RAM in the next
  // cycle, and a bucket never set reads as zero. A level read marks the
  // bucket, tags its next pass and answers when that pass has its level.
  assign read_level = i_read_field == SHAPER_FIELD_LEVEL && shaped_r[i_read_idx];
  assign read_start = i_read_valid && read_state_r == READ_IDLE;
  assign read_setting = read_start
      && (i_read_field == SHAPER_FIELD_RATE || i_read_field == SHAPER_FIELD_BURST);

  always_ff @(posedge i_clk) begin
    if (read_setting) begin
      read_shaped_r     <= shaped_r[i_read_idx];
      read_configured_r <= configured_r[i_read_idx];
    end
  end

  always_comb begin
    read_answer = 1'b0;
    read_data   = '0;
    case (read_state_r)
      READ_IDLE: begin
        // Levels of unshaped buckets and unknown fields read as zero
        if (i_read_valid && !read_level && !read_setting) begin
          read_answer = 1'b1;
        end
      end
      READ_SETTING: begin
        read_answer = 1'b1;
        if (read_configured_r) begin
          if (i_read_field == SHAPER_FIELD_RATE) begin
            read_data = {read_shaped_r, 1'b0, setting_rdata.rate};
          end else begin
            read_data = REG_DATA_W'(setting_rdata.burst);
          end
        end
      end
      READ_ISSUE: begin
        // A bucket set unshaped while its read waits reads as zero
        if (!shaped_r[i_read_idx]) begin
          read_answer = 1'b1;
        end
      end
      READ_LEVEL: begin
        if (wb_level && s10_r.read) begin
          read_answer = 1'b1;
          read_data   = REG_DATA_W'(new_level);
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_state_r <= READ_IDLE;
    end else begin
      case (read_state_r)
        READ_IDLE: begin
          if (read_setting) begin
            read_state_r <= READ_SETTING;
          end else if (read_start && read_level) begin
            read_state_r <= READ_ISSUE;
          end
        end
        READ_SETTING: read_state_r <= READ_IDLE;
        READ_ISSUE: begin
          if (read_answer) begin
            read_state_r <= READ_IDLE;
          end else if (grant_valid && grant_idx == i_read_idx) begin
            read_state_r <= READ_LEVEL;
          end
        end
        READ_LEVEL: if (read_answer) read_state_r <= READ_IDLE;
        default: read_state_r <= READ_IDLE;
      endcase
    end
  end

  assign o_read_ready = read_answer;
  assign o_read_data  = read_data;

`ifndef SYNTHESIS
  // Checks
  a_charge_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown(i_charge_valid) && (!i_charge_valid || !$isunknown({i_charge_idx, i_charge_bytes})));

  a_set_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid && !o_set_ready |=> i_set_valid && $stable({i_set_idx, i_set_shaped, i_set_rate}));

  a_read_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid && read_state_r != READ_IDLE |-> $stable({i_read_idx, i_read_field}));

  a_set_rate_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid && i_set_shaped |-> i_set_rate >= RATE_W'(SHAPER_RATE_MIN) && i_set_burst != '0);

  a_setting_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_setting |-> !grant_valid);

  a_setting_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(set_apply && s1_r.valid));

  a_set_waits_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) set_waiting |=> !s1_r.valid || !i_set_valid);

  a_fresh_pass_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s6_r.valid && s6_r.fresh |-> !level_forward_r && !(wb_level && s10_r.idx == s6_r.idx));

  // The equal compare finds every open cycle that the counter has passed
  for (genvar bucket = 0; bucket < NUM_BUCKETS; bucket++) begin : g_reached_check
    time_t ahead;

    assign ahead = i_time - open_time_r[bucket];

    a_reached_when_passed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        closed_r[bucket] && timed_r[bucket] |-> reached[bucket] == !ahead[TIME_W-1]);
  end

  a_pass_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s6_r.valid |-> !(s7_r.valid && s7_r.idx == s6_r.idx) && !(s8_r.valid && s8_r.idx == s6_r.idx)
      && !(s9_r.valid && s9_r.idx == s6_r.idx));

  a_no_pend_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_charge_valid && shaped_r[i_charge_idx] |-> int'(pend_r[i_charge_idx])
      + int'(i_charge_bytes) < 2 ** PEND_W);

  a_debt_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_level |-> int'(new_level) > -(2 ** DEBT_W) + 1);

  a_level_capped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_level |-> int'(new_level) <= int'(burst_pipe_r[10]));

  a_wait_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_r[5].valid |-> w5_high[50:RECIP_SHIFT-32+WAIT_W-1] == '0);

  a_time_wide_enough :
  assert property (@(posedge i_clk) TIME_W >= 16 && TIME_W <= 32);

  // Every level that enters a refill, from the RAM or forwarded, lies within
  // its bucket's burst
  a_level_within_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s7_r.valid |-> s7_level_r <= level_t'({1'b0, burst_pipe_r[7]}));
`endif

endmodule
