// Maximum-rate buckets of the queues. The picked queue is looked up among
// the recent bucket operations in its pick cycle, and its state is known in
// the update cycle. Every charge, refresh, scrub and setting of a shaped
// queue is then one operation down the bucket pipeline, which tells for the
// next 30 cycles whether the bucket is open. Here we keep the per-queue flags
// and make the operations of our own, for which the picks are held.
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
    input cfg_t              i_cfg,

    // Bucket settings
    input  logic         i_set_valid,
    input  queue_shape_t i_set,
    output logic         o_set_ready,

    // Look-up of the picked queue, in its pick cycle
    input logic i_look_valid,
    input qid_t i_look_qid,

    // State of the looked-up queue, in its update cycle
    output logic                   o_shaped,
    output logic                   o_open,
    output logic                   o_soon,
    output logic [SOON_WAIT_W-1:0] o_open_wait,
    // Cycles to an open cycle after the soon window, known from the result
    output logic                   o_later,
    output logic [     NEXT_W-1:0] o_later_wait,
    // Open cycle after the charge of this update, foreseen by the charge
    // before it, in cycles from the update
    output logic                   o_next_valid,
    output logic [     NEXT_W-1:0] o_next_wait,
    // That open cycle is known to lie beyond the soon window
    output logic                   o_next_far,
    output logic                   o_hot,
    output logic                   o_busy,
    output logic                   o_defer,
    output logic                   o_reply_due,

    // Operation of the update: a charge of the packet taken, or a refresh
    input logic  i_op_valid,
    input logic  i_op_charge,
    input logic  i_op_reply,
    input logic  i_op_late,
    input logic  i_op_front,
    input len_t  i_op_len,
    input port_t i_op_port,
    input logic [SHAPER_OP_COUNT_W-1:0] i_op_count,

    // Queue back from the wheel on time, whose bucket is open
    input logic i_opened_valid,
    input qid_t i_opened_qid,

    // Refresh of a queue whose wait in the wheel was cut short
    input  logic i_refresh_valid,
    input  qid_t i_refresh_qid,
    input  logic [SHAPER_OP_COUNT_W-1:0] i_refresh_count,
    output logic o_refresh_ready,

    // Picks held for the operations of our own
    output logic o_hold,

    // Replies: open within the soon window, or closed with the open cycle
    output logic              o_open_valid,
    output qid_t              o_open_qid,
    output logic              o_open_front,
    output logic [SHAPER_OP_COUNT_W-1:0] o_open_count,
    // The bucket opens only after the first decision that a return can
    // reach, in the cycle given
    output logic              o_open_later,
    output logic [TIME_W-1:0] o_open_time,
    output logic              o_closed_valid,
    output qid_t              o_closed_qid,
    output logic [SHAPER_OP_COUNT_W-1:0] o_closed_count,
    output logic [TIME_W-1:0] o_closed_time,
    output logic              o_closed_cut,

    output logic o_init_done
);

  localparam int QADDR_W = $clog2(NUM_QUEUES);
  // Operations of the last HIST cycles are looked up
  localparam int HIST = 31;
  localparam int AGE_W = $clog2(HIST + 1);
  localparam int OPEN_SPAN = 2 * SOON;
  // Cold stages of the refill multiply
  localparam int COLD_LAST = 4;
  // Picks are held while a new setting passes the cold stages
  localparam int SET_HOLD = COLD_LAST + 2;
  localparam int SET_HOLD_W = $clog2(SET_HOLD + 1);
  // The scrubber visits one queue per 2^SCRUB_SHIFT cycles, two rounds in
  // 2^(TIME_W-3) cycles
  localparam int SCRUB_SHIFT = TIME_W - 4 - QADDR_W > 0 ? TIME_W - 4 - QADDR_W : 0;
  localparam int SCRUB_GAP_W = SCRUB_SHIFT > 0 ? SCRUB_SHIFT : 1;

  typedef logic [QADDR_W-1:0] qaddr_t;

  typedef enum logic [1:0] {
    HOLD_SCRUB,
    HOLD_REFRESH,
    HOLD_SET,
    HOLD_WAIT
  } hold_e;

  // Per-queue flags
  logic   [ NUM_QUEUES-1:0] shaped_r;
  logic   [ NUM_QUEUES-1:0] late_open_r;
  logic   [ NUM_QUEUES-1:0] touched_r;

  // Holds and their operations
  logic                     hold_r;
  hold_e                    hold_kind_r;
  qaddr_t                   hold_qaddr_r;
  logic   [ SET_HOLD_W-1:0] set_left_r;
  logic                     hold_start;
  hold_e                    hold_start_kind;
  logic                     hold_op_r;
  hold_e                    hold_op_kind_r;
  logic                     refresh_req_r;
  qaddr_t                   refresh_qaddr_r;
  logic [SHAPER_OP_COUNT_W-1:0] refresh_count_r;
  logic [SHAPER_OP_COUNT_W-1:0] hold_count_r;
  logic [SHAPER_OP_COUNT_W-1:0] hold_op_count_r;
  logic                     scrub_req_r;
  qaddr_t                   scrub_qaddr_r;
  qaddr_t                   scrub_idx_r;
  logic   [SCRUB_GAP_W-1:0] scrub_gap_r;
  logic                     scrub_visit;

  // Look-up and bucket pipeline
  logic                     read_en;
  qaddr_t                   read_addr;
  logic                     look_valid;
  logic   [      AGE_W-1:0] look_age;
  logic                     record_full;
  logic                     record_reopen;
  logic                     record_reopen_far;
  logic                     issue_valid;
  qaddr_t                   issue_qaddr;
  logic                     issue_hot;
  logic                     y_valid;
  logic                     y_hot;
  logic                     y_deferred;
  qaddr_t                   y_qaddr;
  logic   [    OPEN_SPAN:0] y_soon;
  logic                     y_next_valid;
  logic                     y_next_far;
  logic   [     NEXT_W-1:0] y_next_cycle;

  logic                     init_done_r;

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
      hold_count_r <= refresh_count_r;
    end
  end

  // Only a refresh replies, with the count that the scheduler gave it
  always_ff @(posedge i_clk) begin
    hold_op_count_r <= hold_count_r;
  end

  assign o_hold = hold_r;

  assign o_set_ready = hold_r && hold_kind_r == HOLD_SET;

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
      refresh_count_r <= i_refresh_count;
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
      if (issue_valid) begin
        touched_r[issue_qaddr] <= 1'b1;
      end
      if (y_valid) begin
        late_open_r[y_qaddr] <= y_soon[OPEN_SPAN];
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

  // Look-up, in the pick cycle
  assign read_en   = i_look_valid || hold_r;
  assign read_addr = hold_r ? hold_qaddr_r : qaddr_t'(i_look_qid);

  gtm_queue_shaper_look #(
      .NUM_QUEUES(NUM_QUEUES),
      .SOON      (SOON),
      .COLD_LAST (COLD_LAST),
      .HIST      (HIST)
  ) u_look (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_look_valid  (i_look_valid),
      .i_look_qaddr  (qaddr_t'(i_look_qid)),
      .i_hold        (hold_r),
      .i_shaped      (shaped_r[qaddr_t'(i_look_qid)]),
      .i_late_open   (late_open_r[qaddr_t'(i_look_qid)]),
      .o_look_valid  (look_valid),
      .o_look_age    (look_age),
      .o_shaped      (o_shaped),
      .o_open        (o_open),
      .o_soon        (o_soon),
      .o_open_wait   (o_open_wait),
      .o_later       (o_later),
      .o_later_wait  (o_later_wait),
      .o_next_valid  (o_next_valid),
      .o_next_wait   (o_next_wait),
      .o_next_far    (o_next_far),
      .o_hot         (o_hot),
      .o_reply_due   (o_reply_due),
      .i_issue_valid (issue_valid),
      .i_issue_qaddr (issue_qaddr),
      .i_issue_hot   (issue_hot),
      .i_issue_defer (o_defer),
      .i_record_full (record_full),
      .i_record_reopen(record_reopen),
      .i_record_reopen_far(record_reopen_far),
      .i_y_valid     (y_valid),
      .i_y_hot       (y_hot),
      .i_y_deferred  (y_deferred),
      .i_y_soon      (y_soon),
      .i_y_next_valid(y_next_valid),
      .i_y_next_far  (y_next_far),
      .i_y_next_cycle(y_next_cycle)
  );

  // Bucket pipeline
  gtm_queue_shaper_bucket #(
      .NUM_QUEUES(NUM_QUEUES),
      .TIME_W    (TIME_W),
      .SOON      (SOON),
      .COLD_LAST (COLD_LAST),
      .HIST      (HIST)
  ) u_bucket (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_time           (i_time),
      .i_cfg            (i_cfg),
      .i_read_en        (read_en),
      .i_read_addr      (read_addr),
      .i_set_we         (o_set_ready),
      .i_set_qaddr      (hold_qaddr_r),
      .i_set_rate       (i_set.rate),
      .i_set_burst      (i_set.burst),
      .i_set_recip      (i_set.recip),
      .i_hold_op_valid  (hold_op_r),
      .i_hold_op_set    (hold_op_r && hold_op_kind_r == HOLD_SET),
      .i_hold_op_refresh(hold_op_kind_r == HOLD_REFRESH),
      .i_hold_op_count  (hold_op_count_r),
      .i_op_valid       (i_op_valid),
      .i_op_charge      (i_op_charge),
      .i_op_reply       (i_op_reply),
      .i_op_late        (i_op_late),
      .i_op_front       (i_op_front),
      .i_op_len         (i_op_len),
      .i_op_port        (i_op_port),
      .i_op_count       (i_op_count),
      .i_look_age       (look_age),
      .i_hot            (o_hot),
      .o_record_full    (record_full),
      .o_record_reopen  (record_reopen),
      .o_record_reopen_far(record_reopen_far),
      .o_defer          (o_defer),
      .o_busy           (o_busy),
      .o_issue_valid    (issue_valid),
      .o_issue_qaddr    (issue_qaddr),
      .o_issue_hot      (issue_hot),
      .o_y_valid        (y_valid),
      .o_y_hot          (y_hot),
      .o_y_deferred     (y_deferred),
      .o_y_qaddr        (y_qaddr),
      .o_y_soon         (y_soon),
      .o_y_next_valid   (y_next_valid),
      .o_y_next_far     (y_next_far),
      .o_y_next_cycle   (y_next_cycle),
      .o_open_valid     (o_open_valid),
      .o_open_qid       (o_open_qid),
      .o_open_front     (o_open_front),
      .o_open_count     (o_open_count),
      .o_open_later     (o_open_later),
      .o_open_time      (o_open_time),
      .o_closed_valid   (o_closed_valid),
      .o_closed_qid     (o_closed_qid),
      .o_closed_count   (o_closed_count),
      .o_closed_time    (o_closed_time),
      .o_closed_cut     (o_closed_cut)
  );

`ifndef SYNTHESIS
  // Checks
  qaddr_t                  look_qaddr_r;
  logic   [NUM_QUEUES-1:0] result_closed_r;
  logic                    look_result_closed;

  always_ff @(posedge i_clk) begin
    look_qaddr_r <= qaddr_t'(i_look_qid);
  end

  // Whether the latest result of each queue left its level below zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_closed_r <= '0;
    end else if (y_valid) begin
      result_closed_r[y_qaddr] <= !y_soon[0];
    end
  end

  assign look_result_closed = result_closed_r[look_qaddr_r]
      || y_valid && y_qaddr == look_qaddr_r && !y_soon[0];

  // A bucket reads closed at an update only while the latest result of its
  // queue is below zero, so that every voided pick follows a closing charge
  a_closed_after_closing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      look_valid && o_shaped && !o_open |-> look_result_closed)
  else $error("queue %0d reads closed after a result at or above zero", $sampled(look_qaddr_r));

  a_set_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid && !o_set_ready |=> i_set_valid && $stable(
      i_set
  ));

  a_set_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid && i_set.shaped |-> i_set.rate >= RATE_W'(SHAPER_RATE_MIN) && i_set.burst != '0
      && int'(i_set.qid) < NUM_QUEUES);

  a_refresh_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_refresh_valid && !o_refresh_ready |=> i_refresh_valid && $stable(
      i_refresh_qid
  ));

  a_look_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_look_valid |-> int'(i_look_qid) < NUM_QUEUES);

  a_no_look_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |-> !i_look_valid);

  a_op_of_shaped_look :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op_valid |-> look_valid && o_shaped && !hold_op_r);

  a_op_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op_valid && i_op_charge |-> i_op_len != '0 && i_op_len <= len_t'(MTU_BYTES));

  a_opened_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_opened_valid |-> int'(i_opened_qid) < NUM_QUEUES);

  a_time_wide_enough :
  assert property (@(posedge i_clk) TIME_W >= 16 && TIME_W <= 32);
`endif

endmodule
