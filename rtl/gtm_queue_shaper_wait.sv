// Open cycle of a queue bucket left closed beyond the soon window. The debt
// is multiplied by the reciprocal of the rate, shifted down and rounded up,
// so a bucket is never opened early, and the closed reply names the cycle.
// A reply for an operation made before a setting of its queue names a cycle
// already past, so the queue comes back at once and meets the new setting.
module gtm_queue_shaper_wait
  import gtm_pkg::*;
#(
    parameter int TIME_W = 32,
    parameter int DEBT_W = 44
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [TIME_W-1:0] i_time,

    // Closed result of the level stages, debt and reciprocal registered
    input logic                      i_valid,
    input qid_t                      i_qid,
    input logic [TIME_W-1:0]         i_when,
    input logic [DEBT_W-1:0]         i_debt,
    input logic [SHAPER_RECIP_W-1:0] i_recip,

    // Setting of a queue bucket, as it completes
    input logic i_set_valid,
    input qid_t i_set_qid,

    output logic              o_closed_valid,
    output qid_t              o_closed_qid,
    output logic [TIME_W-1:0] o_closed_time,
    output logic              o_closed_cut
);

  localparam int WAIT_W = 34;
  localparam int RECIP_SHIFT = 43;
  // The multiplier gives every bit above the shift, so that its own check
  // never sees the unset registers of its first cycles; the wait is checked
  // here, on valid operations only
  localparam int PRODUCT_W = 80 - RECIP_SHIFT;
  // A closed bucket waits at most a quarter of the horizon in the wheel
  localparam int CUT_LOG2 = TIME_W - 3;
  // Settings of the last few cycles, enough to cover every operation still
  // in the bucket pipeline
  localparam int SET_LOG = 4;
  localparam int SET_REACH = 32;
  // A logged setting is compared for this many cycles after it was made.
  // The times are only TIME_W bits wide, so without this limit an old
  // setting would match the operations of one window in every wrap of the
  // counter, and their queues would come back before their open cycles.
  localparam int SET_KEEP = 2 * SET_REACH;
  localparam int SET_AGE_W = $clog2(SET_KEEP + 1);
  localparam int STAGES = SHAPER_MUL_LATENCY;

  typedef logic [TIME_W-1:0] time_t;

  typedef struct packed {
    logic  valid;
    qid_t  qid;
    time_t when;
  } wait_op_t;

  wait_op_t            op_r          [1:STAGES];
  logic   [PRODUCT_W-1:0] wait_product;
  logic   [WAIT_W-1:0] wait_cycles;
  logic                cut;
  logic                refile;
  logic                set_valid_r   [SET_LOG];
  qid_t                set_qid_r     [SET_LOG];
  time_t               set_when_r    [SET_LOG];
  logic [SET_AGE_W-1:0] set_age_r    [SET_LOG];

  // Operations beside the multiply
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= STAGES; stage++) begin
        op_r[stage] <= '0;
      end
    end else begin
      op_r[1] <= '{valid: i_valid, qid: i_qid, when: i_when};
      for (int stage = 2; stage <= STAGES; stage++) begin
        op_r[stage] <= op_r[stage-1];
      end
    end
  end

  gtm_mul_pipe #(
      .A_W     (DEBT_W),
      .B_W     (SHAPER_RECIP_W),
      .SHIFT   (RECIP_SHIFT),
      .ROUND_UP(1'b1),
      .OUT_W   (PRODUCT_W)
  ) u_wait_mul (
      .i_clk    (i_clk),
      .i_a      (i_debt),
      .i_b      (i_recip),
      .o_product(wait_product)
  );

  assign wait_cycles = wait_product[WAIT_W-1:0];

  // Settings log
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < SET_LOG; entry++) begin
        set_valid_r[entry] <= 1'b0;
      end
    end else if (i_set_valid) begin
      set_valid_r[0] <= 1'b1;
      for (int entry = 1; entry < SET_LOG; entry++) begin
        set_valid_r[entry] <= set_valid_r[entry-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_set_valid) begin
      set_qid_r[0]  <= i_set_qid;
      set_when_r[0] <= i_time;
      for (int entry = 1; entry < SET_LOG; entry++) begin
        set_qid_r[entry]  <= set_qid_r[entry-1];
        set_when_r[entry] <= set_when_r[entry-1];
      end
    end
  end

  // Ages of the logged settings, held at the limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < SET_LOG; entry++) begin
        set_age_r[entry] <= SET_AGE_W'(SET_KEEP);
      end
    end else if (i_set_valid) begin
      set_age_r[0] <= '0;
      for (int entry = 1; entry < SET_LOG; entry++) begin
        set_age_r[entry] <= set_age_r[entry-1];
      end
    end else begin
      for (int entry = 0; entry < SET_LOG; entry++) begin
        if (set_age_r[entry] != SET_AGE_W'(SET_KEEP)) begin
          set_age_r[entry] <= set_age_r[entry] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    refile = 1'b0;
    for (int entry = 0; entry < SET_LOG; entry++) begin
      if (set_valid_r[entry] && set_age_r[entry] != SET_AGE_W'(SET_KEEP)
          && set_qid_r[entry] == op_r[STAGES].qid
          && set_when_r[entry] - op_r[STAGES].when <= time_t'(SET_REACH)) begin
        refile = 1'b1;
      end
    end
  end

  // Closed reply. A wait beyond the cut is shortened to it, and the queue is
  // refreshed when the wheel gives it back.
  assign cut = wait_cycles >= WAIT_W'(2 ** CUT_LOG2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_closed_valid <= 1'b0;
    end else begin
      o_closed_valid <= op_r[STAGES].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_closed_qid  <= op_r[STAGES].qid;
    o_closed_time <= refile ? op_r[STAGES].when
        : op_r[STAGES].when + (cut ? time_t'(2 ** CUT_LOG2) : time_t'(wait_cycles));
    o_closed_cut  <= cut && !refile;
  end

`ifndef SYNTHESIS
  // A bucket closed beyond the soon window waits at least that long
  a_wait_beyond_soon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_r[STAGES].valid |-> wait_cycles > WAIT_W'(1) && wait_product[PRODUCT_W-1:WAIT_W] == '0);
`endif

endmodule
