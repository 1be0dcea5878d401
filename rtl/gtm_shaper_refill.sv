// Refill and charge pipeline of a shaper lane. A pass refills its bucket's
// level by the rate times the cycles since the bucket's last pass, caps it at
// the burst and takes the pending bytes. The product comes from the shared
// multiplier, and the level is read from RAM a stage before the product
// arrives, with the write-back of an earlier pass of the same bucket
// forwarded. The pending bytes that a pass takes are its bucket's bytes in
// flight less those that the earlier passes of the bucket carry.
module gtm_shaper_refill
  import gtm_pkg::*;
#(
    parameter int NUM_BUCKETS = 128,
    parameter int TIME_W = 32,
    parameter int OPEN_W = 16,
    parameter int PEND_W = 18,
    parameter int INFLIGHT_W = 19,
    parameter int LEVEL_W = 27,
    parameter int DEBT_W = 20
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [TIME_W-1:0] i_time,

    // Issue
    input logic                           i_issue_valid,
    input logic [$clog2(NUM_BUCKETS)-1:0] i_issue_idx,
    input logic                           i_issue_read,
    input logic                           i_issue_fresh,

    // First stage, with the setting and the bytes in flight of its bucket,
    // less the charge on its way
    output logic                           o_take_valid,
    output logic [$clog2(NUM_BUCKETS)-1:0] o_take_idx,
    input  logic [             RATE_W-1:0] i_take_rate,
    input  logic [            BURST_W-1:0] i_take_burst,
    input  logic [     SHAPER_RECIP_W-1:0] i_take_recip,
    input  logic [             TIME_W-1:0] i_take_last,
    input  logic [         INFLIGHT_W-1:0] i_take_inflight,

    // Buckets issued in the last three cycles, and whether a pass of one
    // bucket is anywhere in the pipeline
    output logic [        NUM_BUCKETS-1:0] o_recent,
    input  logic [$clog2(NUM_BUCKETS)-1:0] i_query_idx,
    output logic                           o_query_hit,

    // Result
    output logic                                  o_result_valid,
    output logic        [$clog2(NUM_BUCKETS)-1:0] o_result_idx,
    output logic                                  o_result_read,
    output logic        [             OPEN_W-1:0] o_result_when,
    output logic signed [            LEVEL_W-1:0] o_result_level,
    output logic signed [            LEVEL_W-1:0] o_result_cap,
    output logic        [             PEND_W-1:0] o_result_pend,
    output logic                                  o_result_closed,
    output logic        [ DEBT_W+RATE_FRAC_W-1:0] o_result_debt,
    output logic        [     SHAPER_RECIP_W-1:0] o_result_recip
);

  localparam int IDX_W = $clog2(NUM_BUCKETS);
  localparam int FRAC_W = RATE_FRAC_W;
  localparam int SUM_W = LEVEL_W + 1;
  localparam int PROD_W = RATE_W + 32;
  localparam int PROD_SAT_LOG2 = LEVEL_W - 1 + FRAC_W;
  // Stages: first, setting, operands, six of the product, refill, carry and
  // the cap and charge
  localparam int PROD_STAGE = 3 + SHAPER_MUL_LATENCY;
  localparam int LAST = PROD_STAGE + 3;
  localparam int READ_STAGE = PROD_STAGE - 2;
  localparam int NUM_CARRY_GROUPS = (LAST + 2) / 4;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [OPEN_W-1:0] open_t;
  typedef logic [PEND_W-1:0] pend_t;
  typedef logic [INFLIGHT_W-1:0] inflight_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [FRAC_W-1:0] frac_t;

  typedef struct packed {
    logic  valid;
    logic  read;
    logic  fresh;
    idx_t  idx;
    open_t when;
  } op_t;

  typedef struct packed {
    level_t level;
    frac_t  frac;
  } level_entry_t;

  op_t                               stage_r              [1:LAST];
  logic         [       BURST_W-1:0] burst_r              [2:LAST];
  logic         [SHAPER_RECIP_W-1:0] recip_r              [2:LAST];
  pend_t                             pend_r               [2:LAST];
  logic         [        RATE_W-1:0] rate_r;
  time_t                             last_r;
  time_t                             take_time_r;
  logic         [        RATE_W-1:0] mul_rate_r;
  logic         [              31:0] mul_elapsed_r;
  logic         [        PROD_W-1:0] product;
  time_t                             elapsed;
  pend_t                             carried              [NUM_CARRY_GROUPS];
  inflight_t                         take_pend;

  // Level RAM and forwarding
  level_entry_t                      level_rdata;
  level_entry_t                      level_wdata;
  logic                              level_forward_r;
  level_entry_t                      level_forward_data_r;

  // Refill
  logic                              product_saturate;
  level_t                            product_int;
  frac_t                             product_frac;
  level_t                            level_r;
  frac_t                             frac_r;
  sum_t                              refill_int_r;
  logic         [          FRAC_W:0] refill_frac_r;
  sum_t                              carry_int_r;
  frac_t                             carry_frac_r;

  // Cap and charge
  logic                              over_r;
  level_t                            below_r;
  level_t                            capped_r;
  level_t                            refilled_r;
  logic         [        DEBT_W-1:0] debt_r;
  logic         [        DEBT_W-1:0] debt_less_r;
  logic         [        DEBT_W-1:0] capped_debt_r;
  frac_t                             frac_neg_r;
  frac_t                             frac_last_r;
  level_t                            new_level;
  frac_t                             new_frac;
  logic         [ DEBT_W+FRAC_W-1:0] debt;
  logic                              wb_level;

  // Stages. The time of the first stage's cycle becomes the bucket's refill
  // reference, and only its low bits travel on for the open cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= LAST; stage++) begin
        stage_r[stage] <= '0;
      end
    end else begin
      stage_r[1] <= '{
          valid: i_issue_valid,
          read: i_issue_read,
          fresh: i_issue_fresh,
          idx: i_issue_idx,
          when: '0
      };
      stage_r[2] <= stage_r[1];
      stage_r[2].when <= i_time[OPEN_W-1:0];
      for (int stage = 3; stage <= LAST; stage++) begin
        stage_r[stage] <= stage_r[stage-1];
      end
    end
  end

  assign o_take_valid = stage_r[1].valid;
  assign o_take_idx   = stage_r[1].idx;

  // Bytes carried by the earlier passes of the first stage's bucket. Passes
  // of one bucket are issued at least four cycles apart, so each group of
  // four stages holds at most one of them, and a group only ORs.
  always_comb begin
    for (int group = 0; group < NUM_CARRY_GROUPS; group++) begin
      carried[group] = '0;
    end
    for (int stage = 2; stage <= LAST; stage++) begin
      if (stage_r[stage].valid && stage_r[stage].idx == stage_r[1].idx) begin
        carried[(stage-2)/4] = carried[(stage-2)/4] | pend_r[stage];
      end
    end
    take_pend = i_take_inflight;
    for (int group = 0; group < NUM_CARRY_GROUPS; group++) begin
      take_pend = take_pend - inflight_t'(carried[group]);
    end
  end

  always_ff @(posedge i_clk) begin
    rate_r      <= i_take_rate;
    burst_r[2]  <= i_take_burst;
    recip_r[2]  <= i_take_recip;
    pend_r[2]   <= pend_t'(take_pend);
    last_r      <= i_take_last;
    take_time_r <= i_time;
    for (int stage = 3; stage <= LAST; stage++) begin
      burst_r[stage] <= burst_r[stage-1];
      recip_r[stage] <= recip_r[stage-1];
      pend_r[stage]  <= pend_r[stage-1];
    end
  end

  // Elapsed cycles since the last pass, modulo the counter width. A fresh
  // bucket has no last pass and starts full, so it takes no refill.
  assign elapsed = stage_r[2].fresh ? '0 : take_time_r - last_r;

  always_ff @(posedge i_clk) begin
    mul_rate_r    <= rate_r;
    mul_elapsed_r <= 32'(elapsed);
  end

  // Rate times elapsed
  gtm_mul_pipe #(
      .A_W     (RATE_W),
      .B_W     (32),
      .SHIFT   (0),
      .ROUND_UP(1'b0),
      .OUT_W   (PROD_W)
  ) u_refill_mul (
      .i_clk    (i_clk),
      .i_a      (mul_rate_r),
      .i_b      (mul_elapsed_r),
      .o_product(product)
  );

  // Recent issues
  always_comb begin
    o_recent = '0;
    for (int stage = 1; stage <= 3; stage++) begin
      if (stage_r[stage].valid) begin
        o_recent[stage_r[stage].idx] = 1'b1;
      end
    end
  end

  always_comb begin
    o_query_hit = 1'b0;
    for (int stage = 1; stage <= LAST; stage++) begin
      if (stage_r[stage].valid && stage_r[stage].idx == i_query_idx) begin
        o_query_hit = 1'b1;
      end
    end
  end

  // Level, read two stages ahead of the product. A write-back in the read
  // cycle is missed by the RAM and kept here instead.
  assign level_wdata = '{level: new_level, frac: new_frac};

  gtm_ram_1r1w #(
      .DEPTH(NUM_BUCKETS),
      .WIDTH($bits(level_entry_t))
  ) u_level_ram (
      .i_clk  (i_clk),
      .i_re   (stage_r[READ_STAGE].valid),
      .i_raddr(stage_r[READ_STAGE].idx),
      .o_rdata(level_rdata),
      .i_we   (wb_level),
      .i_waddr(stage_r[LAST].idx),
      .i_wdata(level_wdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_forward_r <= 1'b0;
    end else begin
      level_forward_r <= wb_level && stage_r[LAST].idx == stage_r[READ_STAGE].idx;
    end
    level_forward_data_r <= level_wdata;
  end

  // The level of a fresh bucket is its burst, and the write-back of this
  // cycle is forwarded
  always_ff @(posedge i_clk) begin
    if (stage_r[READ_STAGE+1].fresh) begin
      level_r <= level_t'({1'b0, burst_r[READ_STAGE+1]});
      frac_r  <= '0;
    end else if (wb_level && stage_r[LAST].idx == stage_r[READ_STAGE+1].idx) begin
      level_r <= new_level;
      frac_r  <= new_frac;
    end else if (level_forward_r) begin
      level_r <= level_forward_data_r.level;
      frac_r  <= level_forward_data_r.frac;
    end else begin
      level_r <= level_rdata.level;
      frac_r  <= level_rdata.frac;
    end
  end

  // Product saturated above any level
  assign product_saturate = product[PROD_W-1:PROD_SAT_LOG2] != '0;
  assign product_int = product_saturate ? level_t'(2 ** (LEVEL_W - 1) - 1)
      : level_t'(product[PROD_SAT_LOG2-1:FRAC_W]);
  assign product_frac = product_saturate ? '0 : product[FRAC_W-1:0];

  // Refill: fraction and whole bytes side by side, then the carry
  always_ff @(posedge i_clk) begin
    refill_frac_r <= {1'b0, frac_r} + {1'b0, product_frac};
    refill_int_r  <= sum_t'(level_r) + sum_t'(product_int);
  end

  always_ff @(posedge i_clk) begin
    carry_int_r  <= refill_int_r + sum_t'(refill_frac_r[FRAC_W]);
    carry_frac_r <= refill_frac_r[FRAC_W-1:0];
  end

  // Cap and charge. Both outcomes and their negations are formed in
  // parallel, so the result stage only selects.
  sum_t carry_burst;
  sum_t carry_pend;
  assign carry_burst = sum_t'({1'b0, burst_r[LAST-1]});
  assign carry_pend  = sum_t'({1'b0, pend_r[LAST-1]});

  always_ff @(posedge i_clk) begin
    over_r        <= carry_int_r >= carry_burst;
    below_r       <= level_t'(carry_int_r - carry_pend);
    capped_r      <= level_t'(carry_burst - carry_pend);
    refilled_r    <= level_t'(carry_int_r);
    debt_r        <= DEBT_W'(carry_pend - carry_int_r);
    debt_less_r   <= DEBT_W'(carry_pend + ~carry_int_r);
    capped_debt_r <= DEBT_W'(carry_pend - carry_burst);
    frac_neg_r    <= -carry_frac_r;
    frac_last_r   <= carry_frac_r;
  end

  // New level and, when negative, the debt in LSB
  always_comb begin
    if (over_r) begin
      new_level = capped_r;
      new_frac  = '0;
      debt      = {capped_debt_r, frac_t'(0)};
    end else begin
      new_level = below_r;
      new_frac  = frac_last_r;
      if (frac_last_r == '0) begin
        debt = {debt_r, frac_t'(0)};
      end else begin
        debt = {debt_less_r, frac_neg_r};
      end
    end
  end

  assign wb_level = stage_r[LAST].valid;

  assign o_result_valid  = wb_level;
  assign o_result_idx    = stage_r[LAST].idx;
  assign o_result_read   = stage_r[LAST].read;
  assign o_result_when   = stage_r[LAST].when;
  assign o_result_level  = new_level;
  assign o_result_cap    = over_r ? level_t'({1'b0, burst_r[LAST]}) : refilled_r;
  assign o_result_pend   = pend_r[LAST];
  assign o_result_closed = new_level < 0;
  assign o_result_debt   = debt;
  assign o_result_recip  = recip_r[LAST];

`ifndef SYNTHESIS
  // Checks
  for (genvar group = 0; group < NUM_CARRY_GROUPS; group++) begin : g_group_check
    logic [3:0] hits;

    always_comb begin
      hits = '0;
      for (int stage = 2 + 4 * group; stage <= LAST && stage < 6 + 4 * group; stage++) begin
        hits[stage-2-4*group] = stage_r[stage].valid && stage_r[stage].idx == stage_r[1].idx;
      end
    end

    a_one_pass_per_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_r[1].valid |-> $onehot0(hits));
  end

  a_take_pend_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_r[1].valid |-> take_pend < inflight_t'(2 ** PEND_W));

  a_fresh_pass_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_r[READ_STAGE+1].valid && stage_r[READ_STAGE+1].fresh |-> !level_forward_r
      && !(wb_level && stage_r[LAST].idx == stage_r[READ_STAGE+1].idx));

  // A later pass of a bucket reads its level only after every earlier pass
  // has written or forwards it
  for (genvar stage = READ_STAGE + 2; stage < LAST; stage++) begin : g_spacing
    a_pass_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stage_r[READ_STAGE+1].valid |-> !(stage_r[stage].valid
        && stage_r[stage].idx == stage_r[READ_STAGE+1].idx));
  end

  a_debt_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_level |-> int'(new_level) > -(2 ** DEBT_W) + 1);

  a_level_capped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_level |-> int'(new_level) <= int'(burst_r[LAST]));

  // Every level that enters a refill, from the RAM or forwarded, lies within
  // its bucket's burst
  a_level_within_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_r[READ_STAGE+2].valid |-> level_r <= level_t'({1'b0, burst_r[READ_STAGE+2]}));

  a_cap_above_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_level |-> o_result_cap - level_t'(pend_r[LAST]) == new_level);
`endif

endmodule
