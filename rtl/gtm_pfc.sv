// Priority flow control. Received PFC frames pause classes of the egress ports
// through one timer per (port, priority), and admission counts drive the XOFF
// level of every (ingress port, priority) pair. Each port has an accumulator
// that adds the port speed in Mb/s every cycle and wraps once per quantum
// (512 bit times are 217,600 units at 425 MHz), so a timer only records the
// accumulator at the frame and expires once it has come round Q times.
module gtm_pfc
  import gtm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Received PFC frames, and the pause of every (port, class)
    input  logic [NUM_PORTS-1:0]                                i_pfc_rx_valid,
    input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]               i_pfc_rx_enable,
    input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][QUANTA_W-1:0] i_pfc_rx_quanta,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]               o_pause,

    // Counts of every (ingress port, priority), and the XOFF requests
    input  pg_occ_t   [NUM_PORTS-1:0][NUM_CLASSES-1:0] i_pg_occ,
    input  cell_cnt_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] i_pg_desc,
    output logic      [NUM_PORTS-1:0][NUM_CLASSES-1:0] o_pfc_xoff,

    // Register window
    input  logic     i_win_valid,
    input  win_req_t i_win_req,
    output logic     o_win_ready,
    output win_rsp_t o_win_rsp
);

  localparam int SPEED_W = 18;
  localparam int PHASE_W = 18;
  localparam int TURNS_W = QUANTA_W + 1;
  localparam int QUANTUM_UNITS = 512 * 425;
  localparam int SPEED_MAX = QUANTUM_UNITS - 1;
  localparam int SPEED_RESET = 100_000;
  localparam int PAUSE_EN_LSB = 24;
  localparam int WORD_LSB = 2;

  typedef logic [SPEED_W-1:0] speed_t;
  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [TURNS_W-1:0] turns_t;
  typedef logic [NUM_CLASSES-1:0] prio_mask_t;

  localparam phase_t QUANTUM_PHASE = phase_t'(QUANTUM_UNITS);

  // Settings
  speed_t [NUM_PORTS-1:0] speed_r;
  prio_mask_t [NUM_PORTS-1:0] pause_en_r;
  logic win_ready_r;
  win_rsp_t win_rsp_r;

  port_t win_port;
  speed_t win_speed;
  logic win_speed_bad;
  logic [REG_DATA_W-1:0] read_word;

  assign win_port = i_win_req.addr[WORD_LSB+:PORT_W];
  assign win_speed = i_win_req.wdata[SPEED_W-1:0];
  assign win_speed_bad = win_speed > speed_t'(SPEED_MAX);

  always_comb begin
    read_word = '0;
    read_word[SPEED_W-1:0] = speed_r[win_port];
    read_word[PAUSE_EN_LSB+:NUM_CLASSES] = pause_en_r[win_port];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        speed_r[port] <= speed_t'(SPEED_RESET);
        pause_en_r[port] <= '1;
      end
      win_ready_r <= 1'b0;
      win_rsp_r <= '0;
    end else begin
      win_ready_r <= i_win_valid;
      if (i_win_valid) begin
        win_rsp_r.error <= i_win_req.write && win_speed_bad;
        win_rsp_r.rdata <= i_win_req.write ? '0 : read_word;
        if (i_win_req.write && !win_speed_bad) begin
          speed_r[win_port] <= win_speed;
          pause_en_r[win_port] <= i_win_req.wdata[PAUSE_EN_LSB+:NUM_CLASSES];
        end
      end
    end
  end

  assign o_win_ready = win_ready_r;
  assign o_win_rsp = win_rsp_r;

  // Received frames, one register
  logic [NUM_PORTS-1:0] frame_valid_r;
  prio_mask_t [NUM_PORTS-1:0] frame_enable_r;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][QUANTA_W-1:0] frame_quanta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_valid_r <= '0;
    end else begin
      frame_valid_r <= i_pfc_rx_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_pfc_rx_valid[port]) begin
        frame_enable_r[port] <= i_pfc_rx_enable[port];
        frame_quanta_r[port] <= i_pfc_rx_quanta[port];
      end
    end
  end

  // Bit-time accumulators: turns counts whole quanta and phase the units
  // within the current one
  turns_t [NUM_PORTS-1:0] turns_r;
  phase_t [NUM_PORTS-1:0] phase_r;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_accumulator
    logic [PHASE_W:0] phase_sum;
    logic wrap;

    assign phase_sum = {1'b0, phase_r[port]} + {1'b0, speed_r[port]};
    assign wrap = phase_sum >= {1'b0, QUANTUM_PHASE};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        turns_r[port] <= '0;
        phase_r[port] <= '0;
      end else begin
        turns_r[port] <= turns_r[port] + turns_t'(wrap);
        phase_r[port] <= wrap ? PHASE_W'(phase_sum - {1'b0, QUANTUM_PHASE}) : PHASE_W'(phase_sum);
      end
    end
  end

  // Pause timers. They are flip-flops rather than a RAM because every timer
  // is compared with its accumulator in every cycle.
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] paused_r;
  turns_t due_turns_r[NUM_PORTS][NUM_CLASSES];
  phase_t due_phase_r[NUM_PORTS][NUM_CLASSES];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    for (genvar prio = 0; prio < NUM_CLASSES; prio++) begin : g_prio
      logic load;
      logic [QUANTA_W-1:0] quanta;
      turns_t ahead;
      logic expired;

      assign load = frame_valid_r[port] && frame_enable_r[port][prio] && pause_en_r[port][prio];
      assign quanta = frame_quanta_r[port][prio];

      // The accumulator has reached the due point once it is past it by a
      // whole turn, or in the due turn at or past the recorded phase. While
      // paused it is never more than 2^16 turns short, so the sign is exact.
      assign ahead = turns_r[port] - due_turns_r[port][prio];
      assign expired = ahead == '0 ? phase_r[port] >= due_phase_r[port][prio] : !ahead[TURNS_W-1];

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          paused_r[port][prio] <= 1'b0;
        end else if (load) begin
          paused_r[port][prio] <= quanta != '0;
        end else if (!pause_en_r[port][prio] || expired) begin
          paused_r[port][prio] <= 1'b0;
        end
      end

      always_ff @(posedge i_clk) begin
        if (load) begin
          due_turns_r[port][prio] <= turns_r[port] + turns_t'(quanta);
          due_phase_r[port][prio] <= phase_r[port];
        end
      end
    end
  end

  assign o_pause = paused_r;

  // XOFF with hysteresis, held while the pair has headroom cells
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] xoff_r;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_xoff_port
    for (genvar prio = 0; prio < NUM_CLASSES; prio++) begin : g_xoff_prio
      cell_cnt_t xoff;
      cell_cnt_t xon;
      pg_occ_t occ;
      cell_cnt_t desc;
      logic rise;
      logic fall;

      assign xoff = i_cfg.prio[prio].xoff;
      assign xon = i_cfg.prio[prio].xon;
      assign occ = i_pg_occ[port][prio];
      assign desc = i_pg_desc[port][prio];
      assign rise = occ.headroom != '0 || occ.shared >= xoff || desc >= xoff;
      assign fall = occ.headroom == '0 && occ.shared <= xon && desc <= xon;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          xoff_r[port][prio] <= 1'b0;
        end else begin
          xoff_r[port][prio] <= i_cfg.prio[prio].lossless && (rise || (xoff_r[port][prio] && !fall));
        end
      end
    end
  end

  assign o_pfc_xoff = xoff_r;

  // Settings of other units
  logic unused_cfg;
  logic [NUM_CLASSES-1:0] unused_prio_cfg;
  logic unused_win;

  assign unused_cfg = ^{i_cfg.enable, i_cfg.port, i_cfg.node, i_cfg.pool_size, i_cfg.alpha};
  for (genvar prio = 0; prio < NUM_CLASSES; prio++) begin : g_unused
    assign unused_prio_cfg[prio] = ^{
      i_cfg.prio[prio].pool, i_cfg.prio[prio].pg_limit, i_cfg.prio[prio].headroom
    };
  end
  assign unused_win = ^{i_win_req.addr, i_win_req.wdata};

`ifndef SYNTHESIS
  a_win_answer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_ready |-> $past(i_win_valid));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check
    a_speed_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) speed_r[port] <= speed_t'(SPEED_MAX));

    a_phase_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r[port] < QUANTUM_PHASE);

    for (genvar prio = 0; prio < NUM_CLASSES; prio++) begin : g_check_prio
      a_pause_from_frame :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          paused_r[port][prio] && !$past(paused_r[port][prio]) |-> $past(g_port[port].g_prio[prio].load));

      a_due_in_reach :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          paused_r[port][prio] |-> $signed(g_port[port].g_prio[prio].ahead) <= 1 &&
          $signed(g_port[port].g_prio[prio].ahead) >= -(2 ** QUANTA_W - 1));

      a_lossy_no_xoff :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !$past(i_cfg.prio[prio].lossless) |-> !xoff_r[port][prio]);
    end
  end
`endif

endmodule
