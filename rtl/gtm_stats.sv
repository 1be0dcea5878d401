// Per-queue statistics: transmitted packets and bytes counted at dequeue, and
// drops and marks counted from the admission decisions and the flush walk.
// Each pair of counters lives in its own RAM with a read-modify-write
// pipeline, and software reads one counter at a time through an indirect
// window. A read is an operation in the pipeline, so its clear is atomic with
// the updates around it. A flush drop that keeps meeting counted decisions
// holds one admission request back, which gives it a free cycle.
module gtm_stats
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dequeued copies
    input logic      i_tx_valid,
    input stats_tx_t i_tx,

    // Admission decisions, as on the event port, and whether the decision was
    // for a multicast copy of an unset entry, which counts on no queue
    input logic     i_adm_valid,
    input occ_adm_t i_adm,
    input logic     i_adm_unset,

    // Copies discarded by a flush or delete
    input  logic i_flush_drop_valid,
    input  qid_t i_flush_drop_qid,
    output logic o_flush_drop_ready,

    // Hold the admission request of this cycle back
    output logic o_adm_hold,

    // Register window
    input  logic     i_win_valid,
    input  win_req_t i_win_req,
    output logic     o_win_ready,
    output win_rsp_t o_win_rsp,

    output logic o_init_done
);

  localparam int ADD_W = LEN_W;
  localparam int COUNTER_W = 2;

  // Cycles a flush drop waits before it holds a request back, and the
  // cycles from a request to its decision at this unit
  localparam int FLUSH_WAIT = 4;
  localparam int ADM_LATENCY = 3;
  localparam int WAIT_W = $clog2(FLUSH_WAIT + ADM_LATENCY + 1);

  typedef enum logic [COUNTER_W-1:0] {
    CNT_TX_PACKETS = 2'd0,
    CNT_TX_BYTES   = 2'd1,
    CNT_DROPS      = 2'd2,
    CNT_MARKS      = 2'd3
  } counter_e;

  typedef struct packed {
    logic     clear;
    counter_e counter;
    qid_t     qid;
  } select_t;

  // Window offsets
  localparam logic [5:0] OFFSET_SELECT = 6'h00;
  localparam logic [5:0] OFFSET_LOW = 6'h04;
  localparam logic [5:0] OFFSET_HIGH = 6'h08;

  // Select field positions
  localparam int SELECT_QID_W = 16;
  localparam int SELECT_COUNTER_LSB = 16;
  localparam int SELECT_CLEAR_BIT = 24;

  function automatic logic queue_in_range(qid_t qid);
    return int'(qid) < NUM_QUEUES;
  endfunction

  // Events of each RAM
  logic tx_event;
  logic adm_drop;
  logic adm_mark;
  logic adm_event;
  logic dm_event;
  qid_t dm_qid;

  assign tx_event = i_tx_valid && queue_in_range(i_tx.qid);
  assign adm_drop = !adm_admitted(i_adm.verdict.code);
  assign adm_mark = i_adm.verdict.code == ADM_MARK;
  assign adm_event = i_adm_valid && !i_adm_unset && (adm_drop || adm_mark) && queue_in_range(i_adm.req.qid);

  // A flush drop waits for a cycle without a counted decision. An out-of-range
  // queue number has no counter and is taken at once.
  assign o_flush_drop_ready = !adm_event;
  assign dm_event = adm_event || (i_flush_drop_valid && queue_in_range(i_flush_drop_qid));
  assign dm_qid = adm_event ? i_adm.req.qid : i_flush_drop_qid;

  // Flush share: admission decides at a fixed latency, so the request held
  // back leaves a cycle without a decision ADM_LATENCY cycles later.
  logic flush_wait;
  logic [WAIT_W-1:0] flush_wait_r;

  assign flush_wait = i_flush_drop_valid && adm_event;
  assign o_adm_hold = flush_wait && flush_wait_r == WAIT_W'(FLUSH_WAIT - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_wait_r <= '0;
    end else if (!flush_wait || o_adm_hold) begin
      flush_wait_r <= '0;
    end else begin
      flush_wait_r <= flush_wait_r + 1'b1;
    end
  end

  // Window decode
  logic [5:0] win_offset;
  logic select_access;
  logic low_access;
  logic high_access;
  logic select_bad_queue;
  logic win_error;
  logic read_start;
  select_t select_r;
  logic [31:0] high_r;

  assign win_offset = i_win_req.addr[5:0];
  assign select_access = win_offset == OFFSET_SELECT;
  assign low_access = win_offset == OFFSET_LOW;
  assign high_access = win_offset == OFFSET_HIGH;
  assign select_bad_queue = select_access && i_win_req.write &&
      int'(i_win_req.wdata[SELECT_QID_W-1:0]) >= NUM_QUEUES;
  assign win_error = !(select_access || low_access || high_access) || select_bad_queue ||
      ((low_access || high_access) && i_win_req.write);

  // During the walk a read returns zero at once
  logic tx_init_done;
  logic dm_init_done;
  logic init_done;

  assign init_done = tx_init_done && dm_init_done;
  assign read_start = i_win_valid && low_access && !i_win_req.write && init_done;

  // Counter read waiting for its pipeline
  logic read_pending_r;
  logic tx_read_ready;
  logic dm_read_ready;
  logic tx_read_done;
  logic dm_read_done;
  logic [63:0] tx_read_value;
  logic [63:0] dm_read_value;
  logic read_is_dm;
  logic read_done;
  logic [63:0] read_value;

  assign read_is_dm = select_r.counter inside {CNT_DROPS, CNT_MARKS};
  assign read_done = tx_read_done || dm_read_done;
  assign read_value = dm_read_done ? dm_read_value : tx_read_value;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
    end else if (read_start) begin
      read_pending_r <= 1'b1;
    end else if (read_pending_r && (read_is_dm ? dm_read_ready : tx_read_ready)) begin
      read_pending_r <= 1'b0;
    end
  end

  // Answers: a counter read when its value returns, the rest at once
  always_comb begin
    o_win_ready = (i_win_valid && !read_start) || read_done;
    o_win_rsp = '{error: 1'b0, rdata: '0};
    if (read_done) begin
      o_win_rsp.rdata = read_value[31:0];
    end else if (win_error) begin
      o_win_rsp.error = 1'b1;
    end else if (select_access) begin
      o_win_rsp.rdata[QID_W-1:0] = select_r.qid;
      o_win_rsp.rdata[SELECT_COUNTER_LSB+:COUNTER_W] = select_r.counter;
      o_win_rsp.rdata[SELECT_CLEAR_BIT] = select_r.clear;
    end else if (high_access) begin
      o_win_rsp.rdata = high_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_r <= '0;
      high_r   <= '0;
    end else begin
      if (i_win_valid && select_access && i_win_req.write && !win_error) begin
        select_r <= '{
            clear: i_win_req.wdata[SELECT_CLEAR_BIT],
            counter: counter_e'(i_win_req.wdata[SELECT_COUNTER_LSB+:COUNTER_W]),
            qid: i_win_req.wdata[QID_W-1:0]
        };
      end
      if (i_win_valid && low_access && !i_win_req.write && !init_done) begin
        high_r <= '0;
      end else if (read_done) begin
        high_r <= read_value[63:32];
      end
    end
  end

  // Transmitted packets (low) and bytes (high)
  gtm_stats_rmw #(
      .NUM_QUEUES(NUM_QUEUES),
      .ADD_W     (ADD_W)
  ) u_tx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_event_valid   (tx_event),
      .i_event_qid     (i_tx.qid),
      .i_event_add_low (ADD_W'(1)),
      .i_event_add_high(ADD_W'(i_tx.length)),
      .i_read_valid    (read_pending_r && !read_is_dm),
      .i_read_qid      (select_r.qid),
      .i_read_high     (select_r.counter == CNT_TX_BYTES),
      .i_read_clear    (select_r.clear),
      .o_read_ready    (tx_read_ready),
      .o_read_done     (tx_read_done),
      .o_read_value    (tx_read_value),
      .o_init_done     (tx_init_done)
  );

  // Drops (low) and marks (high)
  gtm_stats_rmw #(
      .NUM_QUEUES(NUM_QUEUES),
      .ADD_W     (ADD_W)
  ) u_drop_mark (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_event_valid   (dm_event),
      .i_event_qid     (dm_qid),
      .i_event_add_low (ADD_W'(!adm_event || adm_drop)),
      .i_event_add_high(ADD_W'(adm_event && adm_mark)),
      .i_read_valid    (read_pending_r && read_is_dm),
      .i_read_qid      (select_r.qid),
      .i_read_high     (select_r.counter == CNT_MARKS),
      .i_read_clear    (select_r.clear),
      .o_read_ready    (dm_read_ready),
      .o_read_done     (dm_read_done),
      .o_read_value    (dm_read_value),
      .o_init_done     (dm_init_done)
  );

  assign o_init_done = init_done;

  logic unused_inputs;

  assign unused_inputs = ^{
    i_win_req.addr[REG_ADDR_W-1:6],
    i_win_req.addr[1:0],
    i_win_req.wdata[REG_DATA_W-1:SELECT_CLEAR_BIT+1],
    i_win_req.wdata[SELECT_CLEAR_BIT-1:SELECT_COUNTER_LSB+COUNTER_W],
    i_adm.req.iport,
    i_adm.req.prio,
    i_adm.req.cells,
    i_adm.req.ecn_capable,
    i_adm.req.mcast,
    i_adm.req.copy_first,
    i_adm.req.copy_last,
    i_adm.verdict.headroom
  };

`ifndef SYNTHESIS
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_start |-> !read_pending_r);

  a_done_one_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tx_read_done && dm_read_done));

  a_done_answers_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_done |-> !i_win_valid);

  // A flush drop is taken within FLUSH_WAIT + ADM_LATENCY cycles
  logic [WAIT_W-1:0] flush_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_flush_drop_valid || o_flush_drop_ready) begin
      flush_age_r <= '0;
    end else begin
      flush_age_r <= flush_age_r + 1'b1;
    end
  end

  a_flush_drop_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_age_r < WAIT_W'(FLUSH_WAIT + ADM_LATENCY));

  a_flush_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_drop_valid && !o_flush_drop_ready |=> i_flush_drop_valid && $stable(
      i_flush_drop_qid
  ));
`endif

endmodule
