// Per-bucket state of a shaper lane, all in flip-flops. Every charge lowers
// the bucket's margin in the cycle of its decision and adds to the bytes it
// has in flight, and every pass result sets the margin again to its capped
// level less the charges still in flight. A bucket is open while its margin
// is zero or more, or when nothing of it is in flight and the open cycle of
// its newest result has come, of which only the low OPEN_W bits are kept and
// compared. The bytes that a pass takes are not kept per bucket, because the
// refill pipeline works them out at the take from the bytes in flight, the
// charge on its way and what the earlier passes of the bucket carry through
// its stages.
module gtm_shaper_nodes
  import gtm_pkg::*;
#(
    parameter int NUM_BUCKETS = 128,
    parameter int OPEN_W = 16,
    parameter bit UNSHAPED_OPEN = 1'b1,
    parameter int PEND_W = 18,
    parameter int LEVEL_W = 27,
    parameter int INFLIGHT_W = 19
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [OPEN_W-1:0] i_time,

    // Charges, in the cycle after the decision
    input logic                           i_charge_valid,
    input logic [$clog2(NUM_BUCKETS)-1:0] i_charge_idx,
    input len_t                           i_charge_len,
    input logic [         OVERHEAD_W-1:0] i_charge_overhead,

    // Settings
    input logic                           i_set_apply,
    input logic [$clog2(NUM_BUCKETS)-1:0] i_set_idx,
    input logic                           i_set_shaped,
    input logic [            BURST_W-1:0] i_set_burst,

    // Issue and the first stage, which takes the pending bytes
    input  logic                           i_grant_valid,
    input  logic [        NUM_BUCKETS-1:0] i_grant,
    input  logic                           i_take_valid,
    input  logic [$clog2(NUM_BUCKETS)-1:0] i_take_idx,
    output logic [         INFLIGHT_W-1:0] o_take_inflight,

    // Marks of the scrubber and of level reads
    input logic                           i_scrub_valid,
    input logic [$clog2(NUM_BUCKETS)-1:0] i_scrub_idx,
    input logic                           i_mark_valid,
    input logic [$clog2(NUM_BUCKETS)-1:0] i_mark_idx,

    // Results of the refill and of the open cycle
    input logic                                  i_result_valid,
    input logic        [$clog2(NUM_BUCKETS)-1:0] i_result_idx,
    input logic                                  i_result_closed,
    input logic signed [            LEVEL_W-1:0] i_result_cap,
    input logic        [             PEND_W-1:0] i_result_pend,
    input logic                                  i_open_valid,
    input logic        [$clog2(NUM_BUCKETS)-1:0] i_open_idx,
    input logic        [             OPEN_W-1:0] i_open_time,
    input logic                                  i_open_far,
    input logic                                  i_open_due,

    output logic [NUM_BUCKETS-1:0] o_shaped,
    output logic [NUM_BUCKETS-1:0] o_configured,
    output logic [NUM_BUCKETS-1:0] o_fresh,
    output logic [NUM_BUCKETS-1:0] o_dirty,
    output logic [NUM_BUCKETS-1:0] o_open
);

  localparam int IDX_W = $clog2(NUM_BUCKETS);
  localparam int MARGIN_W = INFLIGHT_W + 1;
  localparam int WIDE_W = LEVEL_W + 2;
  localparam int NARROW_W = MARGIN_W + 2;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [OPEN_W-1:0] open_t;
  typedef logic [PEND_W-1:0] pend_t;
  typedef logic [INFLIGHT_W-1:0] inflight_t;
  typedef logic signed [MARGIN_W-1:0] margin_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [NARROW_W-1:0] narrow_t;

  // Flags
  logic      [    NUM_BUCKETS-1:0] shaped_r;
  logic      [    NUM_BUCKETS-1:0] configured_r;
  logic      [    NUM_BUCKETS-1:0] fresh_r;
  logic      [    NUM_BUCKETS-1:0] dirty_r;
  logic      [    NUM_BUCKETS-1:0] closed_r;
  logic      [    NUM_BUCKETS-1:0] timed_r;
  logic      [    NUM_BUCKETS-1:0] far_r;
  logic      [    NUM_BUCKETS-1:0] due_r;
  logic      [    NUM_BUCKETS-1:0] reached;

  // Charge on its way, one cycle behind the margin
  logic                            pend_valid_r;
  idx_t                            pend_idx_r;
  logic      [SHAPER_CHARGE_W-1:0] pend_bytes_r;

  // Margins
  margin_t                         margin_r                [NUM_BUCKETS];
  margin_t                         margin_nxt              [NUM_BUCKETS];
  inflight_t                       inflight_r              [NUM_BUCKETS];
  inflight_t                       inflight_nxt            [NUM_BUCKETS];
  logic      [    NUM_BUCKETS-1:0] touched;
  logic      [    NUM_BUCKETS-1:0] shaped_nxt;
  logic      [    NUM_BUCKETS-1:0] open_nxt;

  // Charge
  wide_t                           charge_len;
  wide_t                           charge_overhead;
  wide_t                           charge_sum;
  logic                            charge_none;
  logic                            charge_counted;
  logic                            charge_same;
  narrow_t                         charged_margin;
  margin_t                         charged_margin_sat;
  inflight_t                       charged_inflight;

  // Result
  wide_t                           result_margin;
  wide_t                           result_margin_charged;
  inflight_t                       result_inflight;
  inflight_t                       result_inflight_charged;

  localparam margin_t MARGIN_MAX = margin_t'(2 ** INFLIGHT_W - 1);

  // A margin is kept between -1 and the most that can be in flight. Any
  // negative value closes the bucket alike, and a margin above what can be in
  // flight never reaches zero before the next result sets it again.
  function automatic margin_t saturate(wide_t value);
    if (value[WIDE_W-1]) begin
      return margin_t'(-1);
    end else if (value[WIDE_W-2:INFLIGHT_W] != '0) begin
      return MARGIN_MAX;
    end
    return margin_t'(value);
  endfunction

  // Open cycle reached, looked at from registered state only. An open cycle
  // lies ahead when written, unless it is marked due, so an equal compare
  // finds it. Each bucket has its own register, written by passes only, so
  // that no compare reads through an array.
  for (genvar bucket = 0; bucket < NUM_BUCKETS; bucket++) begin : g_reached
    open_t open_time_r;

    always_ff @(posedge i_clk) begin
      if (i_open_valid && i_open_idx == idx_t'(bucket)) begin
        open_time_r <= i_open_time;
      end
    end

    assign reached[bucket] = closed_r[bucket] && timed_r[bucket]
        && (due_r[bucket] || i_time == open_time_r);

`ifndef SYNTHESIS
    open_t ahead;

    assign ahead = i_time - open_time_r;

    // The equal compare finds every open cycle that the counter has passed
    a_reached_when_passed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        closed_r[bucket] && timed_r[bucket] |-> reached[bucket] == !ahead[OPEN_W-1]);
`endif
  end

  // Charge bytes: length plus the signed overhead, never below zero. The
  // margin takes length and overhead in one three-input add, so the closing
  // of the bucket is known in the cycle of the charge.
  assign charge_len = wide_t'(i_charge_len);
  assign charge_overhead = wide_t'($signed(i_charge_overhead));
  assign charge_sum = charge_len + charge_overhead;
  assign charge_none = charge_sum[WIDE_W-1];
  assign charge_counted = i_charge_valid && shaped_r[i_charge_idx]
      && !(i_set_apply && i_set_idx == i_charge_idx);
  assign charge_same = charge_counted && !charge_none && i_result_valid
      && i_result_idx == i_charge_idx;

  // A margin less a charge can only saturate low, so the late charge bytes
  // go through an add of the margin's width plus two bits and a sign test.
  assign charged_margin = narrow_t'(margin_r[i_charge_idx]) - narrow_t'(i_charge_len)
      - narrow_t'($signed(
      i_charge_overhead
  ));
  assign charged_margin_sat = charge_none ? margin_r[i_charge_idx]
      : charged_margin[NARROW_W-1] ? margin_t'(-1) : margin_t'(charged_margin);
  assign charged_inflight = charge_none ? inflight_r[i_charge_idx]
      : inflight_r[i_charge_idx] + inflight_t'(i_charge_len) + inflight_t'($signed(
      i_charge_overhead
  ));

  // Result: the capped level less every charge still in flight, its own
  // pending bytes included, because the pass has just taken them off
  assign result_margin = wide_t'(i_result_cap) - wide_t'(inflight_r[i_result_idx]);
  assign result_margin_charged = wide_t'(i_result_cap) - wide_t'(inflight_r[i_result_idx])
      - charge_len - charge_overhead;
  assign result_inflight = inflight_r[i_result_idx] - inflight_t'(i_result_pend);
  assign result_inflight_charged = inflight_r[i_result_idx] - inflight_t'(i_result_pend)
      + inflight_t'(i_charge_len) + inflight_t'($signed(
      i_charge_overhead
  ));

  always_comb begin
    for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
      margin_nxt[bucket]   = margin_r[bucket];
      inflight_nxt[bucket] = inflight_r[bucket];
      shaped_nxt[bucket]   = shaped_r[bucket];
    end
    touched = '0;
    if (charge_counted) begin
      margin_nxt[i_charge_idx]   = charged_margin_sat;
      inflight_nxt[i_charge_idx] = charged_inflight;
      touched[i_charge_idx]      = 1'b1;
    end
    if (i_result_valid) begin
      margin_nxt[i_result_idx] = saturate(charge_same ? result_margin_charged : result_margin);
      inflight_nxt[i_result_idx] = charge_same ? result_inflight_charged : result_inflight;
      touched[i_result_idx] = 1'b1;
    end
    if (i_set_apply) begin
      margin_nxt[i_set_idx] = saturate(wide_t'(i_set_burst));
      inflight_nxt[i_set_idx] = '0;
      shaped_nxt[i_set_idx] = i_set_shaped;
      touched[i_set_idx] = 1'b1;
    end
  end

  // Open flags for the pick. The path through the open cycle looks at state
  // one cycle old, so it only needs a bucket left alone in this cycle.
  for (genvar bucket = 0; bucket < NUM_BUCKETS; bucket++) begin : g_open
    assign open_nxt[bucket] = shaped_nxt[bucket] ? !margin_nxt[bucket][MARGIN_W-1]
        || (inflight_r[bucket] == '0 && !closed_r[bucket] && !touched[bucket]) : UNSHAPED_OPEN;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_open <= UNSHAPED_OPEN ? '1 : '0;
      for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        margin_r[bucket]   <= '0;
        inflight_r[bucket] <= '0;
      end
    end else begin
      o_open <= open_nxt;
      for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        margin_r[bucket]   <= margin_nxt[bucket];
        inflight_r[bucket] <= inflight_nxt[bucket];
      end
    end
  end

  // Charge on its way, which marks its bucket in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else begin
      pend_valid_r <= charge_counted;
    end
    pend_idx_r   <= i_charge_idx;
    pend_bytes_r <= charge_none ? '0 : SHAPER_CHARGE_W'(charge_sum);
  end

  assign o_take_inflight = inflight_r[i_take_idx]
      - (pend_valid_r && pend_idx_r == i_take_idx ? inflight_t'(pend_bytes_r) : '0);

  // Flags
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
    end else begin
      // Marks: charges, scrubs, level reads and far open cycles
      for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        if (i_grant_valid && i_grant[bucket]) begin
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
      if (i_scrub_valid && shaped_r[i_scrub_idx]) begin
        dirty_r[i_scrub_idx] <= 1'b1;
      end
      if (i_mark_valid) begin
        dirty_r[i_mark_idx] <= 1'b1;
      end

      if (pend_valid_r) begin
        dirty_r[pend_idx_r] <= 1'b1;
      end

      // Write-backs, the open cycle of an older pass first
      if (i_open_valid) begin
        timed_r[i_open_idx] <= 1'b1;
        far_r[i_open_idx]   <= i_open_far;
        due_r[i_open_idx]   <= i_open_due;
      end
      if (i_result_valid) begin
        closed_r[i_result_idx] <= i_result_closed;
        timed_r[i_result_idx]  <= 1'b0;
      end

      if (i_set_apply) begin
        shaped_r[i_set_idx]     <= i_set_shaped;
        configured_r[i_set_idx] <= 1'b1;
        fresh_r[i_set_idx]      <= 1'b1;
        dirty_r[i_set_idx]      <= 1'b0;
        closed_r[i_set_idx]     <= 1'b0;
        timed_r[i_set_idx]      <= 1'b0;
      end
    end
  end

  assign o_shaped = shaped_r;
  assign o_configured = configured_r;
  assign o_fresh = fresh_r;
  assign o_dirty = dirty_r;

`ifndef SYNTHESIS
  // Pending bytes of every bucket as a plain array, for the checks and for
  // the bytes that the refill pipeline works out at the take
  pend_t pend_model_r     [NUM_BUCKETS];
  logic  model_take_valid_r;
  pend_t model_take_pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int bucket = 0; bucket < NUM_BUCKETS; bucket++) begin
        pend_model_r[bucket] <= '0;
      end
    end else begin
      if (i_take_valid) begin
        pend_model_r[i_take_idx] <= '0;
      end
      if (pend_valid_r) begin
        pend_model_r[pend_idx_r] <= (i_take_valid && i_take_idx == pend_idx_r ? '0
            : pend_model_r[pend_idx_r]) + pend_t'(pend_bytes_r);
      end
      if (i_set_apply) begin
        pend_model_r[i_set_idx] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_take_valid_r <= 1'b0;
    end else begin
      model_take_valid_r <= i_take_valid;
    end
    model_take_pend_r <= pend_model_r[i_take_idx];
  end

  // Checks
  a_no_pend_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_valid_r |-> int'(pend_model_r[pend_idx_r]) + int'(pend_bytes_r) < 2 ** PEND_W);

  a_no_inflight_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      charge_counted && !charge_none |-> int'(inflight_r[i_charge_idx]) + int'(charge_sum)
      < 2 ** INFLIGHT_W);

  a_result_within_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid |-> inflight_r[i_result_idx] >= inflight_t'(i_result_pend));

  // Bytes in flight are the pending bytes, the charge on its way to them and
  // the passes in the pipeline, so nothing is in flight with bytes pending
  for (genvar bucket = 0; bucket < NUM_BUCKETS; bucket++) begin : g_bucket_check
    a_pending_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        shaped_r[bucket] |-> inflight_r[bucket] >= inflight_t'(pend_model_r[bucket]));

    // An unshaped bucket is never charged, marked or given a pass
    a_unshaped_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !shaped_r[bucket] |-> !dirty_r[bucket] && pend_model_r[bucket] == '0
        && inflight_r[bucket] == '0);

    a_margin_within_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) margin_r[bucket] >= margin_t'(-1));
  end

  a_charge_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_charge_valid
  ) && (!i_charge_valid || !$isunknown(
      {i_charge_idx, i_charge_len}
  )));
`endif

endmodule
