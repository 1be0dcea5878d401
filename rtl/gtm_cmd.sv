// Command queue. Commands pushed from the register block wait in a 16-entry
// FIFO and run one at a time: we fetch the head, look up the queue's live bit
// and node, check the arguments, then hand queue settings to the scheduler and
// to admission in that order, or shaper settings to the shaper. A flush or
// delete enters the ordered enqueue stream as a barrier and waits until the
// queue manager has discarded the packets ahead of it. Every command ends with
// one completion entry, and a command only starts while the completion FIFO
// has room for it.
module gtm_cmd
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    localparam int OPCODE_W = 4,
    localparam int STATUS_W = 4,
    localparam int CMD_DEPTH = 16,
    localparam int CPL_DEPTH = 16,
    localparam int CMD_COUNT_W = $clog2(CMD_DEPTH + 1),
    localparam int CPL_COUNT_W = $clog2(CPL_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Push from the command registers
    input  logic                   i_push,
    input  logic [   OPCODE_W-1:0] i_push_opcode,
    input  logic [  CMD_TAG_W-1:0] i_push_tag,
    input  logic [           31:0] i_push_arg0,
    input  logic [           31:0] i_push_arg1,
    input  logic [           31:0] i_push_arg2,
    input  logic [           31:0] i_push_arg3,
    output logic [CMD_COUNT_W-1:0] o_pending,
    output logic                   o_full,

    // Completions
    input  logic                   i_cpl_pop,
    output logic                   o_cpl_valid,
    output logic [   STATUS_W-1:0] o_cpl_status,
    output logic [   OPCODE_W-1:0] o_cpl_opcode,
    output logic [  CMD_TAG_W-1:0] o_cpl_tag,
    output logic [CPL_COUNT_W-1:0] o_cpl_count,
    output logic                   o_done,
    output logic                   o_error,

    input logic                 i_init_done,
    input logic [NUM_PORTS-1:0] i_port_enable,

    // Queue settings
    output logic  o_qcfg_adm_valid,
    output qcfg_t o_qcfg_adm,
    input  logic  i_qcfg_adm_ready,
    output logic  o_qcfg_sched_valid,
    output qcfg_t o_qcfg_sched,
    input  logic  i_qcfg_sched_ready,

    // Barriers into the ordered stream
    output logic o_barrier_valid,
    output enq_t o_barrier,
    input  logic i_barrier_ready,
    input  logic i_barrier_done,

    // Shaper settings
    output logic        o_shaper_cfg_valid,
    output shaper_cfg_t o_shaper_cfg,
    input  logic        i_shaper_cfg_ready
);

  localparam int QIDX_W = $clog2(NUM_QUEUES);
  localparam int ARG_QID_W = 16;
  localparam int ARG_FIELD_W = 8;
  localparam int NODE_ENTRY_W = PORT_W + CLASS_W;
  localparam logic [RATE_W-1:0] MIN_RATE = RATE_W'(4096);

  typedef enum logic [OPCODE_W-1:0] {
    OP_NOP        = 4'd0,
    OP_CREATE     = 4'd1,
    OP_MODIFY     = 4'd2,
    OP_DELETE     = 4'd3,
    OP_FLUSH      = 4'd4,
    OP_MOVE       = 4'd5,
    OP_SET_SHAPER = 4'd6
  } opcode_e;

  typedef enum logic [STATUS_W-1:0] {
    ST_OK             = 4'd0,
    ST_BAD_OPCODE     = 4'd1,
    ST_UNSUPPORTED    = 4'd2,
    ST_BAD_QUEUE      = 4'd3,
    ST_BAD_PORT       = 4'd4,
    ST_BAD_CLASS      = 4'd5,
    ST_BAD_QUANTUM    = 4'd6,
    ST_BAD_PROFILE    = 4'd7,
    ST_QUEUE_LIVE     = 4'd8,
    ST_QUEUE_NOT_LIVE = 4'd9,
    ST_BAD_RATE       = 4'd10,
    ST_BAD_BURST      = 4'd11,
    ST_PORT_DISABLED  = 4'd12
  } status_e;

  typedef struct packed {
    logic [OPCODE_W-1:0]    opcode;
    logic [CMD_TAG_W-1:0]   tag;
    logic [ARG_QID_W-1:0]   qid;
    logic [ARG_FIELD_W-1:0] port;
    logic [ARG_FIELD_W-1:0] cls;
    logic [QUANTUM_W-1:0]   quantum;
    logic [ARG_FIELD_W-1:0] profile;
    shape_target_e          target;
    logic [RATE_W-1:0]      rate;
    logic [BURST_W-1:0]     burst;
    logic                   shaped;
  } cmd_t;

  typedef struct packed {
    status_e              status;
    logic [OPCODE_W-1:0]  opcode;
    logic [CMD_TAG_W-1:0] tag;
  } cpl_t;

  typedef enum logic [3:0] {
    EXEC_IDLE,
    EXEC_LOOKUP,
    EXEC_CHECK,
    EXEC_SCHED,
    EXEC_ADM,
    EXEC_SHAPER,
    EXEC_BARRIER,
    EXEC_WAIT,
    EXEC_DONE
  } exec_e;

  cmd_t push_entry;
  cmd_t head;
  logic cmd_empty;
  logic cmd_pop;

  cpl_t cpl_entry;
  cpl_t cpl_head;
  logic cpl_push;
  logic cpl_full;
  logic cpl_empty;

  exec_e exec_r;
  exec_e exec_nxt;
  cmd_t cur_r;
  cmd_t cur_nxt;
  status_e status_r;
  status_e status_nxt;
  logic live_hit_r;
  logic live_hit_nxt;
  qcfg_t qcfg_r;
  qcfg_t qcfg_nxt;
  shaper_cfg_t shaper_r;
  shaper_cfg_t shaper_nxt;

  logic [NUM_QUEUES-1:0] live_r;
  logic [NUM_QUEUES-1:0] live_nxt;

  logic [QIDX_W-1:0] cur_index;
  logic node_en;
  logic node_we;
  logic [NODE_ENTRY_W-1:0] node_wdata;
  logic [NODE_ENTRY_W-1:0] node_rdata;
  port_t node_port;
  class_t node_cls;

  logic is_create;
  logic is_modify;
  logic is_shaper;
  logic is_delete;
  logic is_flush;
  logic is_move;
  logic is_queue_cmd;
  logic is_node_target;
  status_e check_status;
  qid_t shaper_index;

  // Command FIFO
  always_comb begin
    push_entry = '{
        opcode: i_push_opcode,
        tag: i_push_tag,
        qid: i_push_arg0[15:0],
        port: i_push_arg0[23:16],
        cls: i_push_arg0[31:24],
        quantum: i_push_arg1[15:0],
        profile: i_push_arg1[23:16],
        target: shape_target_e'(i_push_arg1[25:24]),
        rate: i_push_arg2[RATE_W-1:0],
        burst: i_push_arg3[BURST_W-1:0],
        shaped: i_push_arg3[BURST_W]
    };
  end

  gtm_fifo #(
      .DEPTH(CMD_DEPTH),
      .WIDTH($bits(cmd_t))
  ) u_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (push_entry),
      .o_full (o_full),
      .i_pop  (cmd_pop),
      .o_data (head),
      .o_empty(cmd_empty),
      .o_count(o_pending)
  );

  // Completion FIFO
  assign cpl_entry = '{status: status_r, opcode: cur_r.opcode, tag: cur_r.tag};

  gtm_fifo #(
      .DEPTH(CPL_DEPTH),
      .WIDTH($bits(cpl_t))
  ) u_cpl_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (cpl_push),
      .i_data (cpl_entry),
      .o_full (cpl_full),
      .i_pop  (i_cpl_pop),
      .o_data (cpl_head),
      .o_empty(cpl_empty),
      .o_count(o_cpl_count)
  );

  assign o_cpl_valid  = !cpl_empty;
  assign o_cpl_status = cpl_head.status;
  assign o_cpl_opcode = cpl_head.opcode;
  assign o_cpl_tag    = cpl_head.tag;

  // Node of each live queue
  assign cur_index  = cur_r.qid[QIDX_W-1:0];
  assign node_en    = exec_r == EXEC_LOOKUP || node_we;
  assign node_we    = exec_r == EXEC_DONE && status_r == ST_OK && (is_create || is_move);
  assign node_wdata = {qcfg_r.port, qcfg_r.cls};
  assign {node_port, node_cls} = node_rdata;

  gtm_ram_sp #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(NODE_ENTRY_W)
  ) u_node_ram (
      .i_clk  (i_clk),
      .i_en   (node_en),
      .i_we   (node_we),
      .i_addr (cur_index),
      .i_wdata(node_wdata),
      .o_rdata(node_rdata)
  );

  // Argument checks
  assign is_create   = cur_r.opcode == OP_CREATE;
  assign is_modify   = cur_r.opcode == OP_MODIFY;
  assign is_shaper   = cur_r.opcode == OP_SET_SHAPER;
  assign is_delete   = cur_r.opcode == OP_DELETE;
  assign is_flush    = cur_r.opcode == OP_FLUSH;
  assign is_move     = cur_r.opcode == OP_MOVE;
  assign is_queue_cmd = is_delete || is_flush || is_move;
  assign is_node_target = cur_r.target inside {SHAPE_CIR, SHAPE_EIR};

  always_comb begin
    check_status = ST_OK;
    if (cur_r.opcode > OP_SET_SHAPER) begin
      check_status = ST_BAD_OPCODE;
    end else if (is_queue_cmd) begin
      if (cur_r.qid >= ARG_QID_W'(NUM_QUEUES)) begin
        check_status = ST_BAD_QUEUE;
      end else if (is_move && cur_r.port >= ARG_FIELD_W'(NUM_PORTS)) begin
        check_status = ST_BAD_PORT;
      end else if (is_move && cur_r.cls >= ARG_FIELD_W'(NUM_CLASSES)) begin
        check_status = ST_BAD_CLASS;
      end else if (!live_hit_r) begin
        check_status = ST_QUEUE_NOT_LIVE;
      end else if (is_move && !i_port_enable[cur_r.port[PORT_W-1:0]]) begin
        check_status = ST_PORT_DISABLED;
      end
    end else if (is_shaper) begin
      if (cur_r.target == SHAPE_QUEUE && cur_r.qid >= ARG_QID_W'(NUM_QUEUES)) begin
        check_status = ST_BAD_QUEUE;
      end else if (cur_r.target != SHAPE_QUEUE && cur_r.port >= ARG_FIELD_W'(NUM_PORTS)) begin
        check_status = ST_BAD_PORT;
      end else if (is_node_target && cur_r.cls >= ARG_FIELD_W'(NUM_CLASSES)) begin
        check_status = ST_BAD_CLASS;
      end else if (cur_r.shaped && cur_r.rate < MIN_RATE) begin
        check_status = ST_BAD_RATE;
      end else if (cur_r.shaped && cur_r.burst == '0) begin
        check_status = ST_BAD_BURST;
      end
    end else if (is_create || is_modify) begin
      if (cur_r.qid >= ARG_QID_W'(NUM_QUEUES)) begin
        check_status = ST_BAD_QUEUE;
      end else if (is_create && cur_r.port >= ARG_FIELD_W'(NUM_PORTS)) begin
        check_status = ST_BAD_PORT;
      end else if (is_create && cur_r.cls >= ARG_FIELD_W'(NUM_CLASSES)) begin
        check_status = ST_BAD_CLASS;
      end else if (cur_r.quantum == '0) begin
        check_status = ST_BAD_QUANTUM;
      end else if (cur_r.profile >= ARG_FIELD_W'(NUM_PROFILES)) begin
        check_status = ST_BAD_PROFILE;
      end else if (is_create && live_hit_r) begin
        check_status = ST_QUEUE_LIVE;
      end else if (is_modify && !live_hit_r) begin
        check_status = ST_QUEUE_NOT_LIVE;
      end
    end
  end

  // Shaper index by target
  always_comb begin
    case (cur_r.target)
      SHAPE_QUEUE: shaper_index = QID_W'(cur_r.qid);
      SHAPE_PORT:  shaper_index = QID_W'(cur_r.port[PORT_W-1:0]);
      default:     shaper_index = QID_W'(node_of(PORT_W'(cur_r.port), CLASS_W'(cur_r.cls)));
    endcase
  end

  // Execution
  always_comb begin
    exec_nxt     = exec_r;
    cur_nxt      = cur_r;
    status_nxt   = status_r;
    live_hit_nxt = live_hit_r;
    qcfg_nxt     = qcfg_r;
    shaper_nxt   = shaper_r;
    live_nxt     = live_r;
    cmd_pop      = 1'b0;
    cpl_push     = 1'b0;

    case (exec_r)
      EXEC_IDLE: begin
        if (!cmd_empty && !cpl_full && i_init_done) begin
          cur_nxt  = head;
          exec_nxt = EXEC_LOOKUP;
        end
      end

      EXEC_LOOKUP: begin
        live_hit_nxt = live_r[cur_index];
        exec_nxt     = EXEC_CHECK;
      end

      EXEC_CHECK: begin
        status_nxt = check_status;
        qcfg_nxt = '{
            qid: QID_W'(cur_r.qid),
            enable: !is_delete,
            port: is_create || is_move ? PORT_W'(cur_r.port) : node_port,
            cls: is_create || is_move ? CLASS_W'(cur_r.cls) : node_cls,
            quantum: cur_r.quantum,
            profile: PROFILE_W'(cur_r.profile)
        };
        shaper_nxt = '{
            target: cur_r.target,
            index: shaper_index,
            shaped: cur_r.shaped,
            rate: cur_r.rate,
            burst: cur_r.burst
        };
        if (check_status == ST_OK && (is_create || is_modify)) begin
          exec_nxt = EXEC_SCHED;
        end else if (check_status == ST_OK && is_shaper) begin
          exec_nxt = EXEC_SHAPER;
        end else if (check_status == ST_OK && is_delete) begin
          exec_nxt = EXEC_ADM;
        end else if (check_status == ST_OK && is_queue_cmd) begin
          exec_nxt = EXEC_BARRIER;
        end else begin
          exec_nxt = EXEC_DONE;
        end
      end

      EXEC_SCHED: begin
        if (i_qcfg_sched_ready) begin
          exec_nxt = is_delete ? EXEC_DONE : EXEC_ADM;
        end
      end

      EXEC_ADM: begin
        if (i_qcfg_adm_ready) begin
          exec_nxt = is_delete ? EXEC_BARRIER : EXEC_DONE;
        end
      end

      EXEC_BARRIER: begin
        if (i_barrier_ready) begin
          exec_nxt = EXEC_WAIT;
        end
      end

      // A delete makes the scheduler forget the queue once its packets are gone
      EXEC_WAIT: begin
        if (i_barrier_done) begin
          exec_nxt = is_delete ? EXEC_SCHED : EXEC_DONE;
        end
      end

      EXEC_SHAPER: begin
        if (i_shaper_cfg_ready) begin
          exec_nxt = EXEC_DONE;
        end
      end

      EXEC_DONE: begin
        cmd_pop  = 1'b1;
        cpl_push = 1'b1;
        if (status_r == ST_OK && is_create) begin
          live_nxt[cur_index] = 1'b1;
        end
        if (status_r == ST_OK && is_delete) begin
          live_nxt[cur_index] = 1'b0;
        end
        exec_nxt = EXEC_IDLE;
      end

      default: exec_nxt = EXEC_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_r     <= EXEC_IDLE;
      live_r     <= '0;
      cur_r      <= '0;
      status_r   <= ST_OK;
      live_hit_r <= 1'b0;
      qcfg_r     <= '0;
      shaper_r   <= '0;
    end else begin
      exec_r     <= exec_nxt;
      live_r     <= live_nxt;
      cur_r      <= cur_nxt;
      status_r   <= status_nxt;
      live_hit_r <= live_hit_nxt;
      qcfg_r     <= qcfg_nxt;
      shaper_r   <= shaper_nxt;
    end
  end

  // Settings handshakes
  assign o_qcfg_sched_valid = exec_r == EXEC_SCHED;
  assign o_qcfg_sched       = qcfg_r;
  assign o_qcfg_adm_valid   = exec_r == EXEC_ADM;
  assign o_qcfg_adm         = qcfg_r;
  assign o_shaper_cfg_valid = exec_r == EXEC_SHAPER;
  assign o_shaper_cfg       = shaper_r;

  // Completion events
  assign o_done             = cpl_push;
  assign o_error            = cpl_push && status_r != ST_OK;

  // Barrier into the ordered enqueue stream
  always_comb begin
    o_barrier = '0;
    o_barrier.op = is_delete ? ENQ_DELETE : is_move ? ENQ_MOVE : ENQ_FLUSH;
    o_barrier.qid = qcfg_r.qid;
    o_barrier.port = qcfg_r.port;
    o_barrier.cls = qcfg_r.cls;
    o_barrier.tag = cur_r.tag;
  end

  assign o_barrier_valid = exec_r == EXEC_BARRIER;

  logic unused_cmd_inputs;

  assign unused_cmd_inputs = ^{i_push_arg1[31:26], i_push_arg2[31:RATE_W],
                               i_push_arg3[31:BURST_W+1]};

`ifndef SYNTHESIS
  a_push_needs_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);

  a_pending_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pending <= CMD_COUNT_W'(CMD_DEPTH));

  a_cpl_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cpl_count <= CPL_COUNT_W'(CPL_DEPTH));

  a_cpl_pop_needs_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_pop |-> o_cpl_valid);

  a_cpl_push_needs_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_push |-> !cpl_full);

  a_executing_command_is_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_r != EXEC_IDLE |-> !cmd_empty);

  a_one_setting_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({o_qcfg_sched_valid, o_qcfg_adm_valid, o_shaper_cfg_valid}));

  a_start_needs_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      exec_r == EXEC_IDLE && exec_nxt != EXEC_IDLE |-> i_init_done);

  a_sched_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_qcfg_sched_valid && !i_qcfg_sched_ready |=> o_qcfg_sched_valid && $stable(
      o_qcfg_sched
  ));

  a_adm_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_qcfg_adm_valid && !i_qcfg_adm_ready |=> o_qcfg_adm_valid && $stable(
      o_qcfg_adm
  ));

  a_shaper_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_shaper_cfg_valid && !i_shaper_cfg_ready |=> o_shaper_cfg_valid && $stable(
      o_shaper_cfg
  ));

  a_shaper_index_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_shaper_cfg_valid |-> int'(o_shaper_cfg.index) < (o_shaper_cfg.target == SHAPE_QUEUE ?
      NUM_QUEUES : o_shaper_cfg.target == SHAPE_PORT ? NUM_PORTS : NUM_NODES));

  a_adm_after_sched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_qcfg_adm_valid
  ) && o_qcfg_adm.enable |-> $past(
      o_qcfg_sched_valid && i_qcfg_sched_ready
  ));

  a_settings_carry_checked_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_qcfg_sched_valid |-> int'(o_qcfg_sched.qid) < NUM_QUEUES
      && (o_qcfg_sched.quantum != '0 || !o_qcfg_sched.enable));

  a_barrier_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_barrier_valid && !i_barrier_ready |=> o_barrier_valid && $stable(
      o_barrier
  ));

  a_done_only_while_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_barrier_done |-> exec_r == EXEC_WAIT);

  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(exec_r));
`endif

endmodule
