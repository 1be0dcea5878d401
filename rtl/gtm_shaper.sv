// Shaper engine of the class and port buckets. We keep the free-running
// cycle counter, turn each SET_SHAPER record into a rate, burst and rounded-up
// reciprocal for its bucket, hand the charge of every decision to the buckets
// with the overhead of its port, and answer the shaper register window. The
// buckets themselves live in three lanes: class CIR, class EIR and port.
module gtm_shaper
  import gtm_pkg::*;
#(
    parameter int TIME_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    // Only the port overheads are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Settings from SET_SHAPER
    input  logic        i_set_valid,
    input  shaper_cfg_t i_set,
    output logic        o_set_ready,

    // Queue bucket settings and the cycle counter, for the queue shaper
    output logic                 o_queue_set_valid,
    output queue_shape_t         o_queue_set,
    input  logic                 i_queue_set_ready,
    output logic  [TIME_W-1:0]   o_time,

    // Charges of the decision pipeline
    input logic  i_charge_valid,
    input node_t i_charge_node,
    input len_t  i_charge_len,
    input logic  i_charge_committed,

    // Register window, read only
    input  logic     i_win_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  win_req_t i_win_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     o_win_ready,
    output win_rsp_t o_win_rsp,

    // Eligibility for the pick
    output logic [NUM_NODES-1:0] o_cir_ok,
    output logic [NUM_NODES-1:0] o_eir_ok,
    output logic [NUM_PORTS-1:0] o_port_ok
);

  localparam int DIVIDEND_LOG2 = 43;
  localparam int STEP_W = $clog2(DIVIDEND_LOG2 + 1);
  localparam int NUM_LANES = 3;
  localparam int LANE_CIR = 0;
  localparam int LANE_EIR = 1;
  localparam int LANE_PORT = 2;

  typedef enum logic [1:0] {
    SET_IDLE,
    SET_DIVIDE,
    SET_ROUND,
    SET_APPLY
  } set_state_e;

  logic          [            TIME_W-1:0] time_r;

  // Settings
  set_state_e                             set_state_r;
  shaper_cfg_t                            set_r;
  logic          [                  30:0] remainder_r;
  logic          [                  30:0] remainder_shift;
  logic          [                  31:0] quotient_r;
  logic          [            STEP_W-1:0] step_r;
  logic          [         NUM_LANES-1:0] lane_set_valid;
  logic          [         NUM_LANES-1:0] lane_set_ready;
  node_t                                  set_node;

  // Charges
  logic          [        OVERHEAD_W-1:0] charge_overhead;

  // Window
  logic                                   win_busy_r;
  logic          [         NUM_LANES-1:0] win_lane_r;
  node_t                                  win_idx_r;
  shaper_field_e                          win_field_r;
  logic                                   win_error;
  logic          [         NUM_LANES-1:0] win_lane;
  shaper_field_e                          win_field;
  logic                                   win_error_r;
  logic          [         NUM_LANES-1:0] lane_read_ready;
  logic          [        REG_DATA_W-1:0] lane_read_data  [NUM_LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
    end else begin
      time_r <= time_r + 1'b1;
    end
  end

  // Settings. The reciprocal ceil(2^43 / RATE) comes from a restoring
  // divider, one quotient bit per cycle, and fits 32 bits for any rate a
  // command accepts.
  assign remainder_shift = {remainder_r[29:0], step_r == STEP_W'(DIVIDEND_LOG2)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_state_r <= SET_IDLE;
      step_r      <= '0;
    end else begin
      case (set_state_r)
        SET_IDLE: begin
          if (i_set_valid) begin
            set_state_r <= i_set.shaped ? SET_DIVIDE : SET_APPLY;
            step_r      <= STEP_W'(DIVIDEND_LOG2);
          end
        end
        SET_DIVIDE: begin
          step_r <= step_r - 1'b1;
          if (step_r == '0) begin
            set_state_r <= SET_ROUND;
          end
        end
        SET_ROUND: set_state_r <= SET_APPLY;
        SET_APPLY: begin
          if (o_set_ready) begin
            set_state_r <= SET_IDLE;
          end
        end
        default: set_state_r <= SET_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (set_state_r == SET_IDLE && i_set_valid) begin
      set_r       <= i_set;
      remainder_r <= '0;
      quotient_r  <= '0;
    end else if (set_state_r == SET_DIVIDE) begin
      if (remainder_shift >= 31'(set_r.rate)) begin
        remainder_r <= remainder_shift - 31'(set_r.rate);
        quotient_r  <= {quotient_r[30:0], 1'b1};
      end else begin
        remainder_r <= remainder_shift;
        quotient_r  <= {quotient_r[30:0], 1'b0};
      end
    end else if (set_state_r == SET_ROUND) begin
      quotient_r <= quotient_r + 32'(remainder_r != '0);
    end
  end

  assign o_set_ready = set_state_r == SET_APPLY
      && (|lane_set_ready || (o_queue_set_valid && i_queue_set_ready));

  assign o_queue_set_valid = set_state_r == SET_APPLY && set_r.target == SHAPE_QUEUE;
  assign o_queue_set = '{
          qid: set_r.index,
          shaped: set_r.shaped,
          rate: set_r.rate,
          burst: set_r.burst,
          recip: quotient_r
      };
  assign o_time = time_r;

  assign set_node = node_t'(set_r.index);
  assign lane_set_valid[LANE_CIR] = set_state_r == SET_APPLY && set_r.target == SHAPE_CIR;
  assign lane_set_valid[LANE_EIR] = set_state_r == SET_APPLY && set_r.target == SHAPE_EIR;
  assign lane_set_valid[LANE_PORT] = set_state_r == SET_APPLY && set_r.target == SHAPE_PORT;

  // Charges reach the lanes in the cycle after the decision, unregistered,
  // so that a bucket closed by one decision is closed for the pick after the
  // next
  assign charge_overhead = i_cfg.port[i_charge_node[NODE_W-1-:PORT_W]].overhead;

  // Window decode: six tables of 128 nodes, then three of 16 ports
  always_comb begin
    win_error = i_win_req.write;
    win_lane  = '0;
    win_field = SHAPER_FIELD_RATE;
    case (i_win_req.addr[11:9])
      3'd0, 3'd1, 3'd2: begin
        win_lane[LANE_CIR] = 1'b1;
        win_field = shaper_field_e'(i_win_req.addr[10:9]);
      end
      3'd3: begin
        win_lane[LANE_EIR] = 1'b1;
        win_field = SHAPER_FIELD_RATE;
      end
      3'd4: begin
        win_lane[LANE_EIR] = 1'b1;
        win_field = SHAPER_FIELD_BURST;
      end
      3'd5: begin
        win_lane[LANE_EIR] = 1'b1;
        win_field = SHAPER_FIELD_LEVEL;
      end
      3'd6: begin
        win_lane[LANE_PORT] = 1'b1;
        win_field = shaper_field_e'(i_win_req.addr[7:6]);
        if (i_win_req.addr[8] || i_win_req.addr[7:6] == 2'd3) begin
          win_error = 1'b1;
        end
      end
      default: win_error = 1'b1;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_busy_r  <= 1'b0;
      win_error_r <= 1'b0;
      win_lane_r  <= '0;
    end else begin
      win_error_r <= i_win_valid && win_error;
      if (i_win_valid && !win_error) begin
        win_busy_r <= 1'b1;
        win_lane_r <= win_lane;
      end else if (|lane_read_ready) begin
        win_busy_r <= 1'b0;
        win_lane_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_win_valid) begin
      win_idx_r   <= win_lane[LANE_PORT] ? node_t'(i_win_req.addr[5:2]) : i_win_req.addr[8:2];
      win_field_r <= win_field;
    end
  end

  // Answer, registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_win_ready <= 1'b0;
      o_win_rsp   <= '0;
    end else begin
      o_win_ready <= win_error_r || |lane_read_ready;
      o_win_rsp   <= '{error: win_error_r, rdata: '0};
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_read_ready[lane]) begin
          o_win_rsp.rdata <= lane_read_data[lane];
        end
      end
    end
  end

  // Lanes
  gtm_shaper_lane #(
      .NUM_BUCKETS  (NUM_NODES),
      .TIME_W       (TIME_W),
      .UNSHAPED_OPEN(1'b0)
  ) u_cir (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_time        (time_r),
      .i_charge_valid   (i_charge_valid && i_charge_committed),
      .i_charge_idx     (i_charge_node),
      .i_charge_len     (i_charge_len),
      .i_charge_overhead(charge_overhead),
      .i_set_valid   (lane_set_valid[LANE_CIR]),
      .i_set_idx     (set_node),
      .i_set_shaped  (set_r.shaped),
      .i_set_rate    (set_r.rate),
      .i_set_burst   (set_r.burst),
      .i_set_recip   (quotient_r),
      .o_set_ready   (lane_set_ready[LANE_CIR]),
      .i_read_valid  (win_busy_r && win_lane_r[LANE_CIR]),
      .i_read_idx    (win_idx_r),
      .i_read_field  (win_field_r),
      .o_read_ready  (lane_read_ready[LANE_CIR]),
      .o_read_data   (lane_read_data[LANE_CIR]),
      .o_open        (o_cir_ok)
  );

  gtm_shaper_lane #(
      .NUM_BUCKETS  (NUM_NODES),
      .TIME_W       (TIME_W),
      .UNSHAPED_OPEN(1'b1)
  ) u_eir (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_time        (time_r),
      .i_charge_valid   (i_charge_valid),
      .i_charge_idx     (i_charge_node),
      .i_charge_len     (i_charge_len),
      .i_charge_overhead(charge_overhead),
      .i_set_valid   (lane_set_valid[LANE_EIR]),
      .i_set_idx     (set_node),
      .i_set_shaped  (set_r.shaped),
      .i_set_rate    (set_r.rate),
      .i_set_burst   (set_r.burst),
      .i_set_recip   (quotient_r),
      .o_set_ready   (lane_set_ready[LANE_EIR]),
      .i_read_valid  (win_busy_r && win_lane_r[LANE_EIR]),
      .i_read_idx    (win_idx_r),
      .i_read_field  (win_field_r),
      .o_read_ready  (lane_read_ready[LANE_EIR]),
      .o_read_data   (lane_read_data[LANE_EIR]),
      .o_open        (o_eir_ok)
  );

  gtm_shaper_lane #(
      .NUM_BUCKETS  (NUM_PORTS),
      .TIME_W       (TIME_W),
      .UNSHAPED_OPEN(1'b1)
  ) u_port (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_time        (time_r),
      .i_charge_valid   (i_charge_valid),
      .i_charge_idx     (i_charge_node[NODE_W-1-:PORT_W]),
      .i_charge_len     (i_charge_len),
      .i_charge_overhead(charge_overhead),
      .i_set_valid   (lane_set_valid[LANE_PORT]),
      .i_set_idx     (set_node[PORT_W-1:0]),
      .i_set_shaped  (set_r.shaped),
      .i_set_rate    (set_r.rate),
      .i_set_burst   (set_r.burst),
      .i_set_recip   (quotient_r),
      .o_set_ready   (lane_set_ready[LANE_PORT]),
      .i_read_valid  (win_busy_r && win_lane_r[LANE_PORT]),
      .i_read_idx    (win_idx_r[PORT_W-1:0]),
      .i_read_field  (win_field_r),
      .o_read_ready  (lane_read_ready[LANE_PORT]),
      .o_read_data   (lane_read_data[LANE_PORT]),
      .o_open        (o_port_ok)
  );

`ifndef SYNTHESIS
  // Checks
  a_set_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid && !o_set_ready |=> i_set_valid && $stable(i_set));

  a_set_index_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid && i_set.target == SHAPE_PORT |-> int'(i_set.index) < NUM_PORTS);

  a_set_node_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid && i_set.target inside {SHAPE_CIR, SHAPE_EIR} |-> int'(i_set.index) < NUM_NODES);

  a_recip_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      set_state_r == SET_DIVIDE |-> step_r > STEP_W'(31) || !quotient_r[31]);

  a_window_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_win_valid |-> !win_busy_r);

  a_one_lane_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lane_read_ready));

  a_charge_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_charge_valid |-> i_charge_len != '0 && i_charge_len <= len_t'(MTU_BYTES));
`endif

endmodule
