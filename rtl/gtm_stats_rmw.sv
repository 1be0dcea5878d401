// One RAM of per-queue counter pairs with its read-modify-write pipeline. Every
// cycle one operation reads its entry (S0), picks up the writes the read could
// not see (S1) and adds or clears and writes back (S2). Counter reads go first
// while few events wait, and events queue in a FIFO meanwhile.
module gtm_stats_rmw
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    parameter int ADD_W = 16,
    parameter int FIFO_DEPTH = 16,
    parameter int READ_LIMIT = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Events, one per cycle at most, never refused
    input logic               i_event_valid,
    input qid_t               i_event_qid,
    input logic [ADD_W-1:0]   i_event_add_low,
    input logic [ADD_W-1:0]   i_event_add_high,

    // Counter read, and clear with it
    input  logic        i_read_valid,
    input  qid_t        i_read_qid,
    input  logic        i_read_high,
    input  logic        i_read_clear,
    output logic        o_read_ready,
    output logic        o_read_done,
    output logic [63:0] o_read_value,

    output logic o_init_done
);

  localparam int COUNT_W = 64;
  localparam int QADDR_W = $clog2(NUM_QUEUES);
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  typedef logic [QADDR_W-1:0] qaddr_t;
  typedef logic [COUNT_W-1:0] counter_t;

  typedef struct packed {
    counter_t high;
    counter_t low;
  } entry_t;

  typedef struct packed {
    qaddr_t             addr;
    logic [ADD_W-1:0]   add_low;
    logic [ADD_W-1:0]   add_high;
  } event_t;

  typedef struct packed {
    logic             read;
    logic             high;
    logic             clear;
    qaddr_t           addr;
    logic [ADD_W-1:0] add_low;
    logic [ADD_W-1:0] add_high;
  } op_t;

  // Initialization walk
  logic   init_busy_r;
  qaddr_t init_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_addr_r <= '0;
    end else if (init_busy_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == qaddr_t'(NUM_QUEUES - 1)) begin
        init_busy_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_busy_r;

  // Event FIFO
  event_t fifo_in;
  event_t fifo_head;
  logic fifo_full;
  logic fifo_empty;
  logic fifo_pop;
  logic [FIFO_COUNT_W-1:0] fifo_count;

  assign fifo_in = '{
          addr: qaddr_t'(i_event_qid),
          add_low: i_event_add_low,
          add_high: i_event_add_high
      };

  gtm_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH($bits(event_t))
  ) u_event_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_event_valid),
      .i_data (fifo_in),
      .o_full (fifo_full),
      .i_pop  (fifo_pop),
      .o_data (fifo_head),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  // S0: the slot goes to a read unless too many events wait
  logic s0_valid;
  op_t s0_op;

  assign o_read_ready = !init_busy_r && fifo_count <= FIFO_COUNT_W'(READ_LIMIT);
  assign fifo_pop = !init_busy_r && !fifo_empty && !(i_read_valid && o_read_ready);
  assign s0_valid = (i_read_valid && o_read_ready) || fifo_pop;

  always_comb begin
    if (i_read_valid && o_read_ready) begin
      s0_op = '{
          read: 1'b1,
          high: i_read_high,
          clear: i_read_clear,
          addr: qaddr_t'(i_read_qid),
          add_low: '0,
          add_high: '0
      };
    end else begin
      s0_op = '{
          read: 1'b0,
          high: 1'b0,
          clear: 1'b0,
          addr: fifo_head.addr,
          add_low: fifo_head.add_low,
          add_high: fifo_head.add_high
      };
    end
  end

  // Pipeline registers
  logic s1_valid_r;
  op_t s1_op_r;
  logic s2_valid_r;
  op_t s2_op_r;
  entry_t s2_base_r;
  logic last_valid_r;
  qaddr_t last_addr_r;
  entry_t last_entry_r;

  // S2: add, or take the counter and clear it
  entry_t s2_new;
  entry_t ram_rdata;

  always_comb begin
    s2_new.low  = s2_base_r.low + counter_t'(s2_op_r.add_low);
    s2_new.high = s2_base_r.high + counter_t'(s2_op_r.add_high);
    if (s2_op_r.read) begin
      s2_new = s2_base_r;
      if (s2_op_r.clear && s2_op_r.high) begin
        s2_new.high = '0;
      end
      if (s2_op_r.clear && !s2_op_r.high) begin
        s2_new.low = '0;
      end
    end
  end

  // S1: the read missed the write of S2 now and the one of the cycle before
  entry_t s1_base;

  always_comb begin
    s1_base = ram_rdata;
    if (s2_valid_r && s2_op_r.addr == s1_op_r.addr) begin
      s1_base = s2_new;
    end else if (last_valid_r && last_addr_r == s1_op_r.addr) begin
      s1_base = last_entry_r;
    end
  end

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(entry_t))
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (s0_valid),
      .i_raddr(s0_op.addr),
      .o_rdata(ram_rdata),
      .i_we   (init_busy_r || s2_valid_r),
      .i_waddr(init_busy_r ? init_addr_r : s2_op_r.addr),
      .i_wdata(init_busy_r ? '0 : s2_new)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r   <= 1'b0;
      s2_valid_r   <= 1'b0;
      last_valid_r <= 1'b0;
      o_read_done  <= 1'b0;
    end else begin
      s1_valid_r   <= s0_valid;
      s2_valid_r   <= s1_valid_r;
      last_valid_r <= s2_valid_r;
      o_read_done  <= s2_valid_r && s2_op_r.read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid) begin
      s1_op_r <= s0_op;
    end
    if (s1_valid_r) begin
      s2_op_r   <= s1_op_r;
      s2_base_r <= s1_base;
    end
    if (s2_valid_r) begin
      last_addr_r  <= s2_op_r.addr;
      last_entry_r <= s2_new;
    end
    if (s2_valid_r && s2_op_r.read) begin
      o_read_value <= s2_op_r.high ? s2_base_r.high : s2_base_r.low;
    end
  end

`ifndef SYNTHESIS
  // An event is never refused, and none comes before the walk ends
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event_valid |-> !fifo_full);

  a_no_event_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event_valid |-> !init_busy_r);

  a_queue_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_valid |-> int'(i_event_qid) < NUM_QUEUES);

  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid && !o_read_ready |=> i_read_valid && $stable(
      {i_read_qid, i_read_high, i_read_clear}
  ));

  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid && o_read_ready |-> ##3 o_read_done);

  // Shadow of every counter pair, in the order the operations enter S0. A
  // read must return the events taken before it since the last clear, so
  // the forwarding neither loses an event nor counts one twice.
  counter_t shadow_low_r [NUM_QUEUES];
  counter_t shadow_high_r[NUM_QUEUES];
  counter_t expect_r     [3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < NUM_QUEUES; index++) begin
        shadow_low_r[index]  <= '0;
        shadow_high_r[index] <= '0;
      end
    end else begin
      expect_r[1] <= expect_r[0];
      expect_r[2] <= expect_r[1];
      if (s0_valid && !s0_op.read) begin
        shadow_low_r[s0_op.addr]  <= shadow_low_r[s0_op.addr] + counter_t'(s0_op.add_low);
        shadow_high_r[s0_op.addr] <= shadow_high_r[s0_op.addr] + counter_t'(s0_op.add_high);
      end
      if (s0_valid && s0_op.read) begin
        expect_r[0] <= s0_op.high ? shadow_high_r[s0_op.addr] : shadow_low_r[s0_op.addr];
        if (s0_op.clear && s0_op.high) begin
          shadow_high_r[s0_op.addr] <= '0;
        end
        if (s0_op.clear && !s0_op.high) begin
          shadow_low_r[s0_op.addr] <= '0;
        end
      end
    end
  end

  a_read_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_read_done |-> o_read_value == expect_r[2]);
`endif

endmodule
