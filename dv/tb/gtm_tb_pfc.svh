// PFC sources, the XOFF answer of the link partners, and first-beat records

typedef struct {
  logic [NUM_CLASSES-1:0] enable;
  logic [NUM_CLASSES-1:0][QUANTA_W-1:0] quanta;
} pfc_frame_t;

localparam int REG_CMD_ARG2 = 'h0088;
localparam int REG_CMD_ARG3 = 'h008C;
localparam int OP_SET_SHAPER = 6;
localparam int PORT_PFC_RESET = 'hFF01_86A0;
localparam int XOFF_HISTORY = 4096;

function automatic int reg_port_pfc(int port);
  return 'h0140 + 4 * port;
endfunction

pfc_frame_t pfc_frames[NUM_PORTS][$];
longint pfc_last_frame[NUM_PORTS];
int pfc_frames_sent;
bit pfc_check_xoff;

// o_pfc_xoff as the link partners see it, a configurable number of cycles late
logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] xoff_history[XOFF_HISTORY];
int xoff_answer_delay = 20;
longint xoff_rises_seen;
logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] xoff_prev;

// First beats per (port, class), for the tests' own figures
longint first_beat_cycle[NUM_PORTS][NUM_CLASSES];
longint first_beats[NUM_PORTS][NUM_CLASSES];
longint last_tlast_cycle[NUM_PORTS];

initial gm_pfc_init(int'(PFC_EN), int'(!$test$plusargs("no_pfc_check")));

task automatic pfc_send(int port, logic [NUM_CLASSES-1:0] enable, int quanta);
  pfc_frame_t frame;
  frame.enable = enable;
  for (int prio = 0; prio < NUM_CLASSES; prio++) frame.quanta[prio] = QUANTA_W'(quanta);
  pfc_frames[port].push_back(frame);
endtask

// The source of (ingress port, priority) has stopped: it saw XOFF
// xoff_answer_delay cycles ago
function automatic bit partner_paused(int iport, int prio);
  if (cycle < xoff_answer_delay || xoff_answer_delay >= XOFF_HISTORY) return 1'b0;
  return xoff_history[int'((cycle - xoff_answer_delay) % XOFF_HISTORY)][iport][prio];
endfunction

task automatic drive_pfc(bit in_reset);
  logic [NUM_PORTS-1:0] valid = '0;
  for (int port = 0; port < NUM_PORTS; port++)
    if (!in_reset && pfc_frames[port].size() != 0) begin
      pfc_frame_t frame = pfc_frames[port].pop_front();
      valid[port] = 1'b1;
      pfc_rx_enable[port] <= frame.enable;
      pfc_rx_quanta[port] <= frame.quanta;
    end else begin
      pfc_rx_enable[port] <= NUM_CLASSES'(next_random(RNG_MAC));
      pfc_rx_quanta[port] <= {4{next_random(RNG_MAC)}};
    end
  pfc_rx_valid <= valid;
endtask

// Frames and XOFF after the occupancy events of the cycle, then first beats
// before the egress monitor sees them
task automatic monitor_flow_control();
  if (!rst_n) begin
    gm_pfc_reset(cycle);
    xoff_prev = '0;
    return;
  end

  for (int port = 0; port < NUM_PORTS; port++)
    if (pfc_rx_valid[port]) begin
      pfc_last_frame[port] = cycle;
      pfc_frames_sent++;
      for (int prio = 0; prio < NUM_CLASSES; prio++)
        if (pfc_rx_enable[port][prio]) begin
          cover_pfc_frame(port, prio, int'(pfc_rx_quanta[port][prio]));
          gm_pfc_frame(cycle, port, prio, int'(pfc_rx_quanta[port][prio]));
        end
    end

  if ($isunknown(pfc_xoff)) tb_error("o_pfc_xoff is unknown");
  if (occ_adm_valid === 1'b1) gm_pfc_adm(cycle, longint'(occ_adm));
  if (occ_rel_valid === 1'b1) gm_pfc_rel(cycle, int'(occ_rel));
  void'(gm_pfc_xoff(cycle, longint'(pfc_xoff[7:0]), longint'(pfc_xoff[15:8])));
  xoff_history[int'(cycle % XOFF_HISTORY)] = pfc_xoff;
  for (int port = 0; port < NUM_PORTS; port++)
    for (int prio = 0; prio < NUM_CLASSES; prio++)
      if (pfc_xoff[port][prio] === 1'b1 && xoff_prev[port][prio] !== 1'b1) xoff_rises_seen++;
  xoff_prev = pfc_xoff;

  if (m_tvalid === 1'b1 && !$isunknown(m_tdest) && !rx[m_tdest].active) begin
    int port = int'(m_tdest);
    int seq = int'(m_tdata[31:0]);
    int qid = int'(m_tdata[47:32]);
    int length = int'(m_tdata[63:48]);
    if (qid >= 0 && qid < MAX_QUEUES && queue_class[qid] >= 0) begin
      void'(gm_pfc_start(cycle, port, queue_class[qid], seq));
      first_beat_cycle[port][queue_class[qid]] = cycle;
      first_beats[port][queue_class[qid]]++;
      cover_departure(port, qid);
      void'(gm_shape_departure(cycle, qid, length));
      record_departure(qid, port, queue_class[qid], length);
    end
  end
  if (m_tvalid === 1'b1 && m_tlast === 1'b1 && !$isunknown(m_tdest)) last_tlast_cycle[m_tdest] = cycle;
  cover_pause_offsets();
endtask

task automatic port_pfc_write(int port, int speed, logic [NUM_CLASSES-1:0] pause_enable = '1);
  reg_write(reg_port_pfc(port), speed | int'(pause_enable) << 24);
endtask

// SET_SHAPER of one bucket: target 0 queue, 1 CIR, 2 EIR, 3 port
task automatic set_shaper(int target, int qid, int port, int cls, longint rate, int burst, bit shaped = 1'b1);
  reg_write(REG_CMD_ARG2, int'(rate));
  reg_write(REG_CMD_ARG3, burst | int'(shaped) << 24);
  cmd_push(OP_SET_SHAPER, qid | port << 16 | cls << 24, target << 24);
  cover_shaper(target, qid, port, cls, rate, shaped);
endtask
