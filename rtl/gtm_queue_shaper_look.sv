// Recent operations of the queue buckets and the state of a picked queue. In
// the pick cycle the queue is looked up among the operations of the last 31
// cycles. The latest one decides whether a charge can be hot and, while its
// result is fresh, tells exactly whether the bucket is open in each cycle,
// from the level stage by bypass or from the kept open flags.
module gtm_queue_shaper_look
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    parameter int SOON = 15,
    parameter int COLD_LAST = 4,
    parameter int HIST = 31,
    localparam int QADDR_W = $clog2(NUM_QUEUES),
    localparam int SOON_WAIT_W = $clog2(SOON + 1),
    localparam int OPEN_SPAN = 2 * SOON,
    localparam int NEXT_W = $clog2(2 * SOON + 1),
    localparam int AGE_W = $clog2(HIST + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pick cycle: the look-up, and the queue's flags
    input logic i_look_valid,
    input logic [QADDR_W-1:0] i_look_qaddr,
    input logic i_hold,
    input logic i_shaped,
    input logic i_late_open,

    // Update cycle: state of the looked-up queue
    output logic                   o_look_valid,
    output logic [      AGE_W-1:0] o_look_age,
    output logic                   o_shaped,
    output logic                   o_open,
    output logic                   o_soon,
    output logic [SOON_WAIT_W-1:0] o_open_wait,
    output logic                   o_later,
    output logic [     NEXT_W-1:0] o_later_wait,
    output logic                   o_next_valid,
    output logic [     NEXT_W-1:0] o_next_wait,
    output logic                   o_next_far,
    output logic                   o_hot,
    output logic                   o_reply_due,

    // Issue of this cycle, with the full flag of its record and whether its
    // bucket opened at most HIST cycles ago
    input logic               i_issue_valid,
    input logic [QADDR_W-1:0] i_issue_qaddr,
    input logic               i_issue_hot,
    input logic               i_issue_defer,
    input logic               i_record_full,
    input logic               i_record_reopen,
    input logic               i_record_reopen_far,

    // Result stage of the bucket pipeline
    input logic               i_y_valid,
    input logic               i_y_hot,
    input logic               i_y_deferred,
    input logic [OPEN_SPAN:0] i_y_soon,
    input logic               i_y_next_valid,
    input logic               i_y_next_far,
    input logic [ NEXT_W-1:0] i_y_next_cycle
);

  localparam int HOT_Y_AGE = 2;
  localparam int COLD_Y_AGE = COLD_LAST + 2;
  // Span of the open cycle foreseen for the next charge
  localparam int NEXT_SPAN = 2 * SOON;
  localparam int SPAN_W = $clog2(OPEN_SPAN + 1);
  localparam int SOON_IDX_W = $clog2(OPEN_SPAN + SOON + 1);
  // A hot operation's closed reply comes this many cycles after its issue
  localparam int HOT_REPLY_AGE = 10;

  typedef logic [QADDR_W-1:0] qaddr_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [OPEN_SPAN:0] soon_t;
  // Open flags as read by the cycle index, padded to a power of two so that
  // no index passes their end
  typedef logic [2**SPAN_W-1:0] gate_t;

  typedef struct packed {
    logic              valid;
    logic              beyond;
    logic [NEXT_W-1:0] cycle;
  } next_open_t;

  typedef struct packed {
    logic   valid;
    qaddr_t qaddr;
    logic   hot;
    logic   deferred;
  } hist_t;

  logic                    look_valid_r;
  logic                    look_shaped_r;
  logic                    look_late_open_r;
  logic                    look_hit_r;
  age_t                    look_age_r;
  logic                    look_hist_hot_r;
  logic                    look_deferred_r;
  logic                    look_deferred;
  age_t                    look_y_age;
  logic                    look_hit;
  age_t                    look_age;
  logic                    look_hist_hot;
  hist_t                   hist_r           [     1:HIST];
  soon_t                   soon_hist_r      [1:OPEN_SPAN];
  next_open_t              next_hist_r      [1:NEXT_SPAN];
  gate_t                   y_soon;
  next_open_t              y_next_open;
  logic                    gate_exact;
  gate_t                   gate_hist;
  gate_t                   gate_vec;
  logic       [SPAN_W-1:0] gate_idx;
  logic       [SPAN_W-1:0] soon_idx;
  next_open_t              gate_next;
  next_open_t              next_seen;

  assign y_soon = gate_t'(i_y_soon);
  assign y_next_open = '{valid: i_y_next_valid, beyond: i_y_next_far, cycle: i_y_next_cycle};

  // Look-up, in the pick cycle
  always_comb begin
    look_hit = 1'b0;
    look_age = '0;
    look_hist_hot = 1'b0;
    look_deferred = 1'b0;
    for (int age = HIST - 1; age >= 1; age--) begin
      if (hist_r[age].valid && hist_r[age].qaddr == i_look_qaddr) begin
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
      look_valid_r <= i_look_valid && !i_hold;
    end
  end

  always_ff @(posedge i_clk) begin
    look_shaped_r    <= i_shaped;
    look_late_open_r <= i_late_open;
    look_hit_r       <= look_hit;
    look_age_r       <= look_age;
    look_hist_hot_r  <= look_hist_hot;
    look_deferred_r  <= look_deferred;
  end

  assign o_look_valid = look_valid_r;
  assign o_shaped = look_shaped_r;
  assign o_look_age = look_age_r;

  // Operations by age
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int age = 1; age <= HIST; age++) begin
        hist_r[age] <= '0;
      end
    end else begin
      hist_r[1] <= '{
          valid: i_issue_valid,
          qaddr: i_issue_qaddr,
          hot: i_issue_hot,
          deferred: i_issue_hot && i_issue_defer
      };
      for (int age = 2; age <= HIST; age++) begin
        hist_r[age] <= hist_r[age-1];
      end
    end
  end

  // Open cycles foreseen by charges, by age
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
      next_hist_r[HOT_Y_AGE+1] <= i_y_valid && i_y_hot && !i_y_deferred ? y_next_open : '0;
      next_hist_r[HOT_Y_AGE+2] <= i_y_valid && i_y_hot && i_y_deferred ? y_next_open
          : next_hist_r[HOT_Y_AGE+1];
      if (i_y_valid && !i_y_hot) begin
        next_hist_r[COLD_Y_AGE+1] <= y_next_open;
      end
    end
  end

  // Open flags of results, by age
  always_ff @(posedge i_clk) begin
    for (int age = 2; age <= OPEN_SPAN; age++) begin
      soon_hist_r[age] <= soon_hist_r[age-1];
    end
    soon_hist_r[1] <= '0;
    if (i_y_valid && i_y_hot) begin
      soon_hist_r[HOT_Y_AGE+1+int'(i_y_deferred)] <= i_y_soon;
    end
    if (i_y_valid && !i_y_hot) begin
      soon_hist_r[COLD_Y_AGE+1] <= i_y_soon;
    end
  end

  // State for the update. A result that is due in this cycle comes from the
  // level stage by bypass.
  always_comb begin
    gate_hist = '0;
    for (int age = HOT_Y_AGE + 1; age <= OPEN_SPAN; age++) begin
      if (look_age_r == age_t'(age)) begin
        gate_hist = gate_t'(soon_hist_r[age]);
      end
    end
  end

  // A deferred hot charge reaches the level stage one cycle late
  assign look_y_age = look_deferred_r ? age_t'(HOT_Y_AGE + 1) : age_t'(HOT_Y_AGE);

  always_comb begin
    gate_exact = 1'b0;
    gate_vec   = '0;
    gate_idx   = look_age_r > age_t'(OPEN_SPAN) ? SPAN_W'(OPEN_SPAN) : SPAN_W'(look_age_r);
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

  assign o_open = !look_shaped_r || (gate_exact ? gate_vec[gate_idx] : look_late_open_r);

  // The soon window counts from the update, not from the result. A bucket
  // that a charge left closed beyond it can open within it by the time a
  // later pick comes, and that pick must then hold the class rather than
  // send the queue out for a refresh, whose open reply would bring it back
  // before the open cycle. The open flags rise once and stay, so the flag
  // at the end of the window tells whether the bucket opens within it.
  assign soon_idx = gate_idx > SPAN_W'(OPEN_SPAN - SOON) ? SPAN_W'(OPEN_SPAN) : gate_idx + SPAN_W'(SOON);
  assign o_soon = gate_exact && gate_vec[soon_idx];

  // Cycles from the update to the open cycle of a bucket that opens soon,
  // the first flag set. The flags past the soon window of the result are
  // read only for an older result.
  always_comb begin
    o_open_wait = '0;
    for (int cycles = OPEN_SPAN; cycles > SOON; cycles--) begin
      if (gate_vec[cycles] && SPAN_W'(cycles) > gate_idx
          && SOON_IDX_W'(cycles) <= gate_idx + SOON_IDX_W'(SOON)) begin
        o_open_wait = SOON_WAIT_W'(cycles - int'(gate_idx));
      end
    end
    for (int cycles = SOON; cycles >= 1; cycles--) begin
      if (gate_vec[cycles] && SPAN_W'(cycles) > gate_idx) begin
        o_open_wait = SOON_WAIT_W'(cycles - int'(gate_idx));
      end
    end
  end

  // Cycles from the update to the open cycle of a bucket that opens after
  // the soon window but within the span of the result
  assign o_later = gate_exact && !o_soon && gate_vec[OPEN_SPAN];

  always_comb begin
    o_later_wait = '0;
    for (int cycles = OPEN_SPAN; cycles > SOON; cycles--) begin
      if (gate_vec[cycles]) begin
        o_later_wait = NEXT_W'(cycles - int'(gate_idx));
      end
    end
  end

  // Foresight for the charge of this update, from the charge before it.
  // The history is read by compare, so that no age can index past its end.
  always_comb begin
    next_seen = '0;
    for (int age = 1; age <= NEXT_SPAN; age++) begin
      if (look_age_r == age_t'(age)) begin
        next_seen = next_hist_r[age];
      end
    end
  end

  always_comb begin
    gate_next = '0;
    if (gate_exact) begin
      gate_next = look_age_r == (look_hist_hot_r ? look_y_age : age_t'(COLD_Y_AGE)) ? y_next_open
          : next_seen;
    end
  end

  assign o_next_valid = gate_next.valid;
  // Beyond the span of the charge before, and so beyond the soon window of
  // this update only while that charge is at most that far back
  assign o_next_far = gate_next.beyond && look_age_r <= age_t'(NEXT_SPAN - SOON)
      || !look_hit_r && i_record_reopen && i_record_reopen_far;
  assign o_next_wait = gate_next.cycle > NEXT_W'(look_age_r) ? gate_next.cycle - NEXT_W'(look_age_r)
      : '0;

  // A hot charge that finds the level stage taken, by a cold operation or a
  // deferred charge, waits one cycle in the deferred slot. A charge after a
  // recent open cycle is hot also beside other queues of its class. With no
  // open cycle foreseen, its next pick can be voided, which costs the class
  // one decision, far less than the wait of a cold charge.
  assign o_hot = look_hit_r ? (look_hist_hot_r ? look_age_r >= look_y_age
      : look_age_r >= age_t'(COLD_Y_AGE)) : i_record_full || i_record_reopen;
  assign o_reply_due = look_hit_r && look_hist_hot_r
      && look_age_r < age_t'(HOT_REPLY_AGE + int'(look_deferred_r));

endmodule
