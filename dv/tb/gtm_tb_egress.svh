// MAC models on the egress stream

typedef enum int {
  READY_ALWAYS,
  READY_DUTY,
  READY_STALLS,
  READY_NEVER
} ready_mode_e;

ready_mode_e ready_mode[NUM_PORTS];
int ready_duty[NUM_PORTS];
int ready_run_max[NUM_PORTS];
int ready_stall_max[NUM_PORTS];
int ready_left[NUM_PORTS];
bit ready_on[NUM_PORTS];
bit ready_all;

logic [NUM_PORTS-1:0] ready_prev;
rx_state_t rx[NUM_PORTS];
int rx_reports;

// Queue settings as the tests created them, for the figures
int queue_port[MAX_QUEUES];
int queue_class[MAX_QUEUES];

// Figures
longint egress_packets;
longint egress_bytes;
longint egress_beats;
longint port_packets[NUM_PORTS];
longint class_packets[NUM_PORTS][NUM_CLASSES];
longint class_bytes[NUM_PORTS][NUM_CLASSES];
longint queue_bytes[MAX_QUEUES];

function automatic void set_ready(int port, ready_mode_e mode, int duty = 500, int run_max = 400,
                                  int stall_max = 3000);
  ready_mode[port] = mode;
  ready_duty[port] = duty;
  ready_run_max[port] = run_max;
  ready_stall_max[port] = stall_max;
  ready_left[port] = 0;
  ready_on[port] = 1'b0;
endfunction

function automatic void set_ready_all(ready_mode_e mode, int duty = 500);
  for (int port = 0; port < NUM_PORTS; port++) set_ready(port, mode, duty);
endfunction

function automatic void set_ready_random();
  for (int port = 0; port < NUM_PORTS; port++)
    case (random_range(RNG_TEST, 0, 3))
      0: set_ready(port, READY_ALWAYS);
      1: set_ready(port, READY_DUTY, random_range(RNG_TEST, 100, 900));
      2: set_ready(port, READY_STALLS, 500, random_range(RNG_TEST, 10, 400), random_range(RNG_TEST, 10, 2000));
      default: set_ready(port, READY_DUTY, random_range(RNG_TEST, 900, 1000));
    endcase
endfunction

task automatic drive_ready();
  logic [NUM_PORTS-1:0] ready;
  for (int port = 0; port < NUM_PORTS; port++)
    case (ready_mode[port])
      READY_ALWAYS: ready[port] = 1'b1;
      READY_DUTY: ready[port] = random_chance(RNG_MAC, ready_duty[port]);
      READY_STALLS: begin
        if (ready_left[port] == 0) begin
          ready_on[port] = !ready_on[port];
          ready_left[port] = random_range(RNG_MAC, 1, ready_on[port] ? ready_run_max[port] : ready_stall_max[port]);
        end
        ready_left[port]--;
        ready[port] = ready_on[port];
      end
      default: ready[port] = 1'b0;
    endcase
  if (ready_all) ready = '1;
  m_tready <= ready;
endtask

function automatic void rx_note(int port, string message);
  rx_reports++;
  if (rx_reports <= PRINT_LIMIT) $display("egress at cycle %0d, port %0d: %s", cycle, port, message);
endfunction

// One beat into the packet being reassembled for its port. A packet that
// breaks the format is still reported to the model at its tlast, marked bad.
task automatic receive_beat(int port);
  rx_state_t state = rx[port];
  keep_t keep;
  data_t mask;

  if (!state.active) begin
    state.active = 1'b1;
    state.seq = int'(m_tdata[31:0]);
    state.qid = int'(m_tdata[47:32]);
    state.length = int'(m_tdata[63:48]);
    state.beat = 0;
    state.ok = 1'b1;
    if (state.length < HEADER_BYTES || state.length > MTU_BYTES) begin
      rx_note(port, $sformatf("header of seq %0d gives length %0d", state.seq, state.length));
      state.ok = 1'b0;
      state.beats = MTU_CELLS;
    end else begin
      state.beats = cells_of_length(state.length);
    end
  end

  keep = state.beat == state.beats - 1 ? keep_of_count(last_beat_bytes(state.length)) : '1;
  if (state.beat >= state.beats) begin
    if (state.ok) rx_note(port, $sformatf("seq %0d has no tlast on beat %0d", state.seq, state.beats));
    state.ok = 1'b0;
  end else if (m_tkeep !== keep) begin
    if (state.ok) rx_note(port, $sformatf("seq %0d beat %0d has tkeep %h", state.seq, state.beat, m_tkeep));
    state.ok = 1'b0;
  end

  for (int lane = 0; lane < KEEP_W; lane++) mask[8*lane+:8] = {8{keep[lane]}};
  if (!egress_data_ok(port, state.seq, state.qid, state.length, state.beat, m_tdata, mask)) begin
    if (state.ok) rx_note(port, $sformatf("seq %0d beat %0d data differs", state.seq, state.beat));
    state.ok = 1'b0;
  end

  if (m_tlast) begin
    if (state.beat != state.beats - 1 && state.ok) begin
      rx_note(port, $sformatf("seq %0d has tlast on beat %0d of %0d", state.seq, state.beat, state.beats));
      state.ok = 1'b0;
    end
    gm_pkt_recv(cycle, port, state.seq, state.qid, state.length, state.ok);
    cover_packet_end(state.qid, state.length);
    egress_mark_check(port, state.seq);
    egress_packets++;
    egress_bytes += state.length;
    port_packets[port]++;
    if (state.qid >= 0 && state.qid < MAX_QUEUES && queue_class[state.qid] >= 0) begin
      queue_bytes[state.qid] += state.length;
      class_packets[port][queue_class[state.qid]]++;
      class_bytes[port][queue_class[state.qid]] += state.length;
    end
    state.active = 1'b0;
  end else if (state.beat > MTU_CELLS + 8) begin
    tb_error($sformatf("port %0d: no tlast after %0d beats", port, state.beat + 1));
    state.active = 1'b0;
  end
  state.beat++;
  rx[port] = state;
endtask

// The one-cycle ready rule: a beat for a port only in a cycle that follows
// one with that port's ready high, and taken as it comes
task automatic monitor_egress();
  if (!rst_n) begin
    for (int port = 0; port < NUM_PORTS; port++) rx[port].active = 1'b0;
    ready_prev = m_tready;
    return;
  end
  if ($isunknown(m_tvalid)) tb_error("o_m_tvalid is unknown");
  else if (m_tvalid) begin
    if ($isunknown(m_tdest) || $isunknown(m_tlast)) begin
      tb_error("o_m_tdest or o_m_tlast is unknown on a beat");
    end else begin
      if (!ready_prev[m_tdest])
        tb_error($sformatf("beat for port %0d after a cycle with its ready low", m_tdest));
      egress_beats++;
      receive_beat(int'(m_tdest));
    end
  end
  ready_prev = m_tready;
endtask

function automatic bit egress_idle();
  for (int port = 0; port < NUM_PORTS; port++) if (rx[port].active) return 1'b0;
  return 1'b1;
endfunction
