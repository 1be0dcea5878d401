// Formal harness of the counter read-modify-write pipeline: every event is
// added once, and a read returns the sum of the events before it since the
// last clear
module stats_rmw_formal
  import gtm_pkg::*;
(
    input logic       i_clk,
    input logic       i_event_valid,
    input qid_t       i_event_qid,
    input logic [1:0] i_event_add_low,
    input logic [1:0] i_event_add_high,
    input logic       i_read_valid,
    input qid_t       i_read_qid,
    input logic       i_read_high,
    input logic       i_read_clear
);

  localparam int NUM_QUEUES = 2;
  localparam int FIFO_DEPTH = 4;
  localparam int READ_LIMIT = 2;

  // Sums stay below 256 within the depth of the proof, so the low byte of
  // each counter holds all of it, and the prover can drop the upper bits.
  localparam int SUM_W = 8;

  logic rst_n_r = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
  end

  logic        read_ready;
  logic        read_done;
  logic [63:0] read_value;
  logic        init_done;

  gtm_stats_rmw #(
      .NUM_QUEUES(NUM_QUEUES),
      .ADD_W     (2),
      .FIFO_DEPTH(FIFO_DEPTH),
      .READ_LIMIT(READ_LIMIT)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_event_valid   (i_event_valid),
      .i_event_qid     (i_event_qid),
      .i_event_add_low (i_event_add_low),
      .i_event_add_high(i_event_add_high),
      .i_read_valid    (i_read_valid),
      .i_read_qid      (i_read_qid),
      .i_read_high     (i_read_high),
      .i_read_clear    (i_read_clear),
      .o_read_ready    (read_ready),
      .o_read_done     (read_done),
      .o_read_value    (read_value),
      .o_init_done     (init_done)
  );

  // Operations in the order the pipeline takes them (its first stage), and
  // events as they arrive
  logic       take;
  logic       take_read;
  logic [0:0] take_queue;

  assign take = u_dut.s0_valid;
  assign take_read = u_dut.s0_op.read;
  assign take_queue = u_dut.s0_op.addr;

  logic [SUM_W-1:0] low_r[NUM_QUEUES];
  logic [SUM_W-1:0] high_r[NUM_QUEUES];
  logic [SUM_W-1:0] arrived_low_r[NUM_QUEUES];
  logic [SUM_W-1:0] taken_low_r[NUM_QUEUES];
  logic [SUM_W-1:0] expect_r[3];
  logic [ 2:0] expect_valid_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      expect_valid_r <= '0;
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        low_r[queue] <= '0;
        high_r[queue] <= '0;
        arrived_low_r[queue] <= '0;
        taken_low_r[queue] <= '0;
      end
    end else begin
      expect_valid_r <= {expect_valid_r[1:0], take && take_read};
      expect_r[1] <= expect_r[0];
      expect_r[2] <= expect_r[1];
      if (i_event_valid) begin
        arrived_low_r[i_event_qid[0]] <= arrived_low_r[i_event_qid[0]]
            + SUM_W'(i_event_add_low);
      end
      if (take && !take_read) begin
        low_r[take_queue] <= low_r[take_queue] + SUM_W'(u_dut.s0_op.add_low);
        high_r[take_queue] <= high_r[take_queue] + SUM_W'(u_dut.s0_op.add_high);
        taken_low_r[take_queue] <= taken_low_r[take_queue] + SUM_W'(u_dut.s0_op.add_low);
      end
      if (take && take_read) begin
        expect_r[0] <= u_dut.s0_op.high ? high_r[take_queue] : low_r[take_queue];
        if (u_dut.s0_op.clear && u_dut.s0_op.high) begin
          high_r[take_queue] <= '0;
        end
        if (u_dut.s0_op.clear && !u_dut.s0_op.high) begin
          low_r[take_queue] <= '0;
        end
      end
    end
  end

  // Events come after the walk into a FIFO with room, and a read waits for
  // ready with its fields held
  logic       read_wait_r;
  logic [2:0] read_fields_r;

  always_ff @(posedge i_clk) begin
    read_wait_r <= rst_n_r && i_read_valid && !read_ready;
    read_fields_r <= {i_read_qid[0], i_read_high, i_read_clear};
  end

  always_comb begin
    if (rst_n_r) begin
      assume (!i_event_valid || (init_done && !u_dut.fifo_full && i_event_qid < NUM_QUEUES));
      assume (!i_read_valid || i_read_qid < NUM_QUEUES);
      assume (!read_wait_r || (i_read_valid
          && {i_read_qid[0], i_read_high, i_read_clear} == read_fields_r));
    end
  end

  // Low bytes of a counter pair of the RAM or the pipeline, and an operation
  // applied to them
  typedef struct packed {
    logic [SUM_W-1:0] high;
    logic [SUM_W-1:0] low;
  } pair_t;

  function automatic pair_t low_bytes(logic [127:0] entry);
    return '{high: entry[64+:SUM_W], low: entry[0+:SUM_W]};
  endfunction

  function automatic pair_t apply(pair_t value, logic [6:0] op);
    pair_t result;
    logic read;
    logic high;
    logic clear;
    logic [1:0] add_low;
    logic [1:0] add_high;
    {read, high, clear, add_low, add_high} = {op[6:4], op[3:0]};
    result = value;
    if (!read) begin
      result.low = value.low + SUM_W'(add_low);
      result.high = value.high + SUM_W'(add_high);
    end else if (clear && high) begin
      result.high = '0;
    end else if (clear) begin
      result.low = '0;
    end
    return result;
  endfunction

  // Every counter as the pipeline holds it: the RAM, then the write of S2,
  // then the operation in S1
  logic  [6:0] s1_op;
  logic        s1_queue;
  logic        s2_queue;
  pair_t       after_s2 [NUM_QUEUES];
  pair_t       after_s1 [NUM_QUEUES];
  pair_t       s1_read;
  logic        s1_read_ok;
  logic        values_ok;
  logic        expect_ok;
  logic  [SUM_W-1:0] waiting_low[NUM_QUEUES];
  logic        waiting_ok;

  assign s1_op = {u_dut.s1_op_r.read, u_dut.s1_op_r.high, u_dut.s1_op_r.clear,
                  u_dut.s1_op_r.add_low, u_dut.s1_op_r.add_high};
  assign s1_queue = u_dut.s1_op_r.addr;
  assign s2_queue = u_dut.s2_op_r.addr;

  always_comb begin
    values_ok = 1'b1;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      after_s2[queue] = u_dut.s2_valid_r && s2_queue == 1'(queue) ? low_bytes(u_dut.s2_new)
          : low_bytes(u_dut.u_ram.g_array.mem_r[queue]);
      after_s1[queue] = u_dut.s1_valid_r && s1_queue == 1'(queue)
          ? apply(after_s2[queue], s1_op) : after_s2[queue];
      values_ok = values_ok && after_s1[queue] == pair_t'{high: high_r[queue], low: low_r[queue]};
    end
  end

  // The read of S1 saw the RAM before the write of the cycle before, if any
  always_comb begin
    s1_read = u_dut.last_valid_r && u_dut.last_addr_r == s1_queue
        ? low_bytes(u_dut.last_entry_r) : low_bytes(u_dut.u_ram.g_array.rdata_r);
    s1_read_ok = !u_dut.s1_valid_r
        || s1_read == low_bytes(u_dut.u_ram.g_array.mem_r[s1_queue]);
  end

  // Values that the reads in flight will return
  always_comb begin
    expect_ok = expect_valid_r[0] == (u_dut.s1_valid_r && u_dut.s1_op_r.read)
        && expect_valid_r[1] == (u_dut.s2_valid_r && u_dut.s2_op_r.read)
        && expect_valid_r[2] == read_done;
    if (expect_valid_r[0]) begin
      expect_ok = expect_ok && expect_r[0] == (u_dut.s1_op_r.high ? after_s2[s1_queue].high
          : after_s2[s1_queue].low);
    end
    if (expect_valid_r[1]) begin
      expect_ok = expect_ok && expect_r[1] == (u_dut.s2_op_r.high
          ? low_bytes(u_dut.s2_base_r).high : low_bytes(u_dut.s2_base_r).low);
    end
  end

  // Events that arrived and wait in the FIFO
  always_comb begin
    waiting_ok = u_dut.u_event_fifo.count_r <= FIFO_DEPTH && u_dut.u_event_fifo.wr_ptr_r
        == 2'(32'(u_dut.u_event_fifo.rd_ptr_r) + 32'(u_dut.u_event_fifo.count_r));
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      waiting_low[queue] = taken_low_r[queue];
      for (int index = 0; index < FIFO_DEPTH; index++) begin
        if (2'(index - int'(u_dut.u_event_fifo.rd_ptr_r)) < u_dut.u_event_fifo.count_r
            && u_dut.u_event_fifo.mem_r[index][4] == 1'(queue)) begin
          waiting_low[queue] = waiting_low[queue] + SUM_W'(u_dut.u_event_fifo.mem_r[index][3:2]);
        end
      end
      waiting_ok = waiting_ok && waiting_low[queue] == arrived_low_r[queue];
    end
  end

  // Nothing moves during the walk, and the entries walked are zero
  logic walk_ok;

  always_comb begin
    walk_ok = !u_dut.init_busy_r || (!u_dut.s1_valid_r && !u_dut.s2_valid_r
        && !u_dut.last_valid_r && u_dut.u_event_fifo.count_r == '0 && expect_valid_r == '0);
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (u_dut.init_busy_r) begin
        walk_ok = walk_ok && low_r[queue] == '0 && high_r[queue] == '0
            && arrived_low_r[queue] == taken_low_r[queue]
            && (queue >= int'(u_dut.init_addr_r)
            || low_bytes(u_dut.u_ram.g_array.mem_r[queue]) == '0);
      end
    end
  end

  logic nothing_waits;

  always_comb begin
    nothing_waits = 1'b1;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      nothing_waits = nothing_waits && arrived_low_r[queue] == taken_low_r[queue];
    end
  end

  always_comb begin
    if (rst_n_r) begin
      // A read returns the sum of the events taken before it since the clear
      a_read_value : assert (!read_done || (expect_valid_r[2]
          && read_value[SUM_W-1:0] == expect_r[2]));

      // Every event that arrived is taken once the FIFO is empty
      a_events_taken : assert (!u_dut.fifo_empty || nothing_waits);

      // The pipeline, the forwarding and the FIFO hold the counters exactly
      a_values : assert (u_dut.init_busy_r || values_ok);
      a_s1_read : assert (s1_read_ok);
      a_expect : assert (expect_ok);
      a_waiting : assert (waiting_ok);
      a_walk : assert (walk_ok);
    end
  end

endmodule
