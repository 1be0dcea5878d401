// Registers of the APB block: the address decode and access checks of the
// transfer that gtm_csr holds, the read data, and the settings, interrupt,
// error counter and command argument registers with their writes. gtm_csr
// sequences the transfer and the register windows around them.
module gtm_csr_regs
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    parameter int NUM_CELLS = 16384,
    parameter bit PFC_EN = 1'b1,
    parameter bit WRED_EN = 1'b1,
    parameter bit MCAST_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Transfer held in gtm_csr's registers
    input logic [15:0] i_addr,
    input logic        i_write,
    input logic [31:0] i_wdata,
    input logic        i_full_strobe,
    input logic        i_write_commit,

    // Decode of the transfer
    output logic        o_access_error,
    output logic        o_window,
    output win_e        o_win_sel,
    output logic        o_cpl_read,
    output logic [31:0] o_read_value,

    // Command queue
    output logic                 o_cmd_push,
    output logic [         31:0] o_cmd_arg0,
    output logic [         31:0] o_cmd_arg1,
    output logic [         31:0] o_cmd_arg2,
    output logic [         31:0] o_cmd_arg3,
    input  logic [          4:0] i_cmd_pending,
    input  logic                 i_cmd_full,
    input  logic                 i_cpl_valid,
    input  logic [          3:0] i_cpl_status,
    input  logic [          3:0] i_cpl_opcode,
    input  logic [CMD_TAG_W-1:0] i_cpl_tag,
    input  logic [          4:0] i_cpl_count,
    input  logic                 i_cmd_done,
    input  logic                 i_cmd_error,

    output cfg_t      o_cfg,
    output logic      o_irq,
    input  logic      i_init_done,
    input  events_t   i_events,
    input  cell_cnt_t i_free_cells
);

  localparam int ADDR_W = 16;
  localparam int DATA_W32 = 32;
  localparam int OPCODE_W = 4;
  localparam int STATUS_W = 4;
  localparam int CMD_COUNT_W = 5;
  localparam int CPL_COUNT_W = 5;
  localparam int NUM_IRQS = 4;
  localparam int NUM_COUNTERS = 3;
  localparam int COUNTER_W = 32;
  localparam logic [DATA_W32-1:0] ARG1_MASK = 32'h03FF_FFFF;
  localparam logic [DATA_W32-1:0] ARG2_MASK = 32'h3FFF_FFFF;
  localparam logic [DATA_W32-1:0] ARG3_MASK = 32'h01FF_FFFF;
  localparam int REG_INDEX_W = NODE_W;

  localparam logic [DATA_W32-1:0] ID_VALUE = 32'h4754_4D31;
  localparam logic [DATA_W32-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [ALPHA_W-1:0] ALPHA_RESET = ALPHA_W'(ALPHA_MAX_CODE);
  localparam logic [QUANTUM_W-1:0] CLASS_QUANTUM_RESET = QUANTUM_W'(MTU_BYTES);
  localparam logic [OVERHEAD_W-1:0] OVERHEAD_RESET = OVERHEAD_W'(20);

  // Global registers
  localparam logic [ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [ADDR_W-1:0] ADDR_VERSION = 16'h0004;
  localparam logic [ADDR_W-1:0] ADDR_BUILD_SIZES = 16'h0008;
  localparam logic [ADDR_W-1:0] ADDR_BUILD_FEATURES = 16'h000C;
  localparam logic [ADDR_W-1:0] ADDR_STATUS = 16'h0010;
  localparam logic [ADDR_W-1:0] ADDR_CTRL = 16'h0014;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0020;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h0024;
  localparam logic [ADDR_W-1:0] ADDR_LEN_ERROR_COUNT = 16'h0040;
  localparam logic [ADDR_W-1:0] ADDR_HEADROOM_FAULT_COUNT = 16'h0044;
  localparam logic [ADDR_W-1:0] ADDR_DROP_COUNT = 16'h0048;
  localparam logic [ADDR_W-1:0] ADDR_CMD_ARG0 = 16'h0080;
  localparam logic [ADDR_W-1:0] ADDR_CMD_ARG1 = 16'h0084;
  localparam logic [ADDR_W-1:0] ADDR_CMD_ARG2 = 16'h0088;
  localparam logic [ADDR_W-1:0] ADDR_CMD_ARG3 = 16'h008C;
  localparam logic [ADDR_W-1:0] ADDR_CMD = 16'h0090;
  localparam logic [ADDR_W-1:0] ADDR_CMD_STATUS = 16'h0094;
  localparam logic [ADDR_W-1:0] ADDR_CMD_CPL = 16'h0098;

  // Table bases and their sizes as powers of two
  localparam logic [ADDR_W-1:0] BASE_PORT = 16'h0100;
  localparam int SIZE_PORT_LOG2 = 6;
  localparam logic [ADDR_W-1:0] BASE_NODE = 16'h0200;
  localparam int SIZE_NODE_LOG2 = 9;
  localparam logic [ADDR_W-1:0] BASE_PRIO = 16'h0400;
  localparam int SIZE_PRIO_LOG2 = 8;
  localparam logic [ADDR_W-1:0] BASE_POOL = 16'h0500;
  localparam int SIZE_POOL_LOG2 = 4;
  localparam logic [ADDR_W-1:0] BASE_PROFILE = 16'h0580;
  localparam int SIZE_PROFILE_LOG2 = 5;

  // Unit windows and their sizes as powers of two
  localparam logic [ADDR_W-1:0] BASE_PORT_SPEED = 16'h0140;
  localparam int SIZE_PORT_SPEED_LOG2 = 6;
  localparam logic [ADDR_W-1:0] BASE_WRED = 16'h0600;
  localparam int SIZE_WRED_LOG2 = 8;
  localparam logic [ADDR_W-1:0] BASE_MCAST_QUEUE = 16'h0800;
  localparam int SIZE_MCAST_QUEUE_LOG2 = 9;
  localparam logic [ADDR_W-1:0] BASE_GROUP_WINDOW = 16'h0A00;
  localparam int SIZE_GROUP_WINDOW_LOG2 = 6;
  localparam logic [ADDR_W-1:0] BASE_STATS_WINDOW = 16'h0C00;
  localparam int SIZE_STATS_WINDOW_LOG2 = 6;
  localparam logic [ADDR_W-1:0] BASE_SHAPER = 16'h1000;
  localparam int SIZE_SHAPER_LOG2 = 12;

  // Word offsets in a priority block
  localparam logic [2:0] PRIO_WORD_MAP = 3'd0;
  localparam logic [2:0] PRIO_WORD_PG_LIMIT = 3'd1;
  localparam logic [2:0] PRIO_WORD_XOFF = 3'd2;
  localparam logic [2:0] PRIO_WORD_XON = 3'd3;
  localparam logic [2:0] PRIO_WORD_HEADROOM = 3'd4;

  // Interrupt status bits
  localparam int IRQ_CMD_DONE = 0;
  localparam int IRQ_CMD_ERROR = 1;
  localparam int IRQ_LEN_ERROR = 2;
  localparam int IRQ_HEADROOM_FAULT = 3;

  // Counter indices
  localparam int COUNT_LEN_ERROR = 0;
  localparam int COUNT_HEADROOM_FAULT = 1;
  localparam int COUNT_DROP = 2;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_RESERVED,
    REG_ID,
    REG_VERSION,
    REG_BUILD_SIZES,
    REG_BUILD_FEATURES,
    REG_STATUS,
    REG_CTRL,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_COUNT,
    REG_CMD_ARG0,
    REG_CMD_ARG1,
    REG_CMD_ARG2,
    REG_CMD_ARG3,
    REG_CMD,
    REG_CMD_STATUS,
    REG_CMD_CPL,
    REG_PORT,
    REG_NODE,
    REG_PRIO_MAP,
    REG_PG_LIMIT,
    REG_XOFF,
    REG_XON,
    REG_HEADROOM,
    REG_POOL_SIZE,
    REG_ALPHA,
    REG_WINDOW
  } reg_e;

  function automatic logic in_block(logic [ADDR_W-1:0] addr, logic [ADDR_W-1:0] base,
                                    int size_log2);
    return (addr >> size_log2) == (base >> size_log2);
  endfunction

  function automatic cfg_t cfg_reset_value();
    cfg_t value;
    value = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      value.port[p].overhead = OVERHEAD_RESET;
    end
    for (int n = 0; n < NUM_NODES; n++) begin
      value.node[n].quantum = CLASS_QUANTUM_RESET;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      value.prio[c].pg_limit = CELL_CNT_W'(NUM_CELLS);
      value.prio[c].xoff = CELL_CNT_W'(NUM_CELLS);
      value.prio[c].xon = CELL_CNT_W'(NUM_CELLS);
    end
    value.pool_size[0] = CELL_CNT_W'(NUM_CELLS);
    for (int r = 0; r < NUM_PROFILES; r++) begin
      value.alpha[r] = ALPHA_RESET;
    end
    return value;
  endfunction

  localparam cfg_t CFG_RESET = cfg_reset_value();

  // The transfer and the command queue, under the names that gtm_csr gives them
  logic [ADDR_W-1:0] addr_r;
  logic write_r;
  logic [DATA_W32-1:0] wdata_r;
  logic full_strobe_r;
  logic write_commit;
  logic [CMD_COUNT_W-1:0] cmd_pending;
  logic cmd_full;
  logic cpl_valid;
  logic [STATUS_W-1:0] cpl_status;
  logic [OPCODE_W-1:0] cpl_opcode;
  logic [CMD_TAG_W-1:0] cpl_tag;
  logic [CPL_COUNT_W-1:0] cpl_count;
  logic cmd_done;
  logic cmd_error;

  assign addr_r        = i_addr;
  assign write_r       = i_write;
  assign wdata_r       = i_wdata;
  assign full_strobe_r = i_full_strobe;
  assign write_commit  = i_write_commit;
  assign cmd_pending   = i_cmd_pending;
  assign cmd_full      = i_cmd_full;
  assign cpl_valid     = i_cpl_valid;
  assign cpl_status    = i_cpl_status;
  assign cpl_opcode    = i_cpl_opcode;
  assign cpl_tag       = i_cpl_tag;
  assign cpl_count     = i_cpl_count;
  assign cmd_done      = i_cmd_done;
  assign cmd_error     = i_cmd_error;

  // Decode
  reg_e reg_sel;
  logic [REG_INDEX_W-1:0] reg_index;
  win_e win_sel;
  logic read_only;
  logic write_error;
  logic access_error;
  logic [DATA_W32-1:0] read_value;

  // Registers
  cfg_t cfg_r;
  cfg_t cfg_nxt;
  logic [NUM_IRQS-1:0] irq_status_r;
  logic [NUM_IRQS-1:0] irq_status_nxt;
  logic [NUM_IRQS-1:0] irq_enable_r;
  logic [NUM_IRQS-1:0] irq_enable_nxt;
  logic irq_r;
  logic irq_nxt;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count_r;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count_nxt;
  logic [DATA_W32-1:0] cmd_arg0_r;
  logic [DATA_W32-1:0] cmd_arg0_nxt;
  logic [DATA_W32-1:0] cmd_arg1_r;
  logic [DATA_W32-1:0] cmd_arg1_nxt;
  logic [DATA_W32-1:0] cmd_arg2_r;
  logic [DATA_W32-1:0] cmd_arg2_nxt;
  logic [DATA_W32-1:0] cmd_arg3_r;
  logic [DATA_W32-1:0] cmd_arg3_nxt;
  events_t events_r;
  logic [NUM_COUNTERS-1:0] count_event;
  logic [NUM_COUNTERS-1:0] count_clear;
  logic [NUM_IRQS-1:0] irq_set;
  logic [NUM_IRQS-1:0] irq_clear;
  logic cmd_push;

  assign o_access_error = access_error;
  assign o_window       = reg_sel == REG_WINDOW;
  assign o_win_sel      = win_sel;
  assign o_cpl_read     = reg_sel == REG_CMD_CPL;
  assign o_read_value   = read_value;
  assign o_cmd_push     = cmd_push;
  assign o_cmd_arg0     = cmd_arg0_r;
  assign o_cmd_arg1     = cmd_arg1_r;
  assign o_cmd_arg2     = cmd_arg2_r;
  assign o_cmd_arg3     = cmd_arg3_r;

  // Address decode
  always_comb begin
    reg_sel   = REG_NONE;
    reg_index = '0;
    win_sel   = WIN_PORT_SPEED;

    if (addr_r[1:0] != 2'b00) begin
      reg_sel = REG_NONE;
    end else if (addr_r[ADDR_W-1:8] == '0) begin
      case (addr_r)
        ADDR_ID: reg_sel = REG_ID;
        ADDR_VERSION: reg_sel = REG_VERSION;
        ADDR_BUILD_SIZES: reg_sel = REG_BUILD_SIZES;
        ADDR_BUILD_FEATURES: reg_sel = REG_BUILD_FEATURES;
        ADDR_STATUS: reg_sel = REG_STATUS;
        ADDR_CTRL: reg_sel = REG_CTRL;
        ADDR_IRQ_STATUS: reg_sel = REG_IRQ_STATUS;
        ADDR_IRQ_ENABLE: reg_sel = REG_IRQ_ENABLE;
        ADDR_LEN_ERROR_COUNT: begin
          reg_sel   = REG_COUNT;
          reg_index = REG_INDEX_W'(COUNT_LEN_ERROR);
        end
        ADDR_HEADROOM_FAULT_COUNT: begin
          reg_sel   = REG_COUNT;
          reg_index = REG_INDEX_W'(COUNT_HEADROOM_FAULT);
        end
        ADDR_DROP_COUNT: begin
          reg_sel   = REG_COUNT;
          reg_index = REG_INDEX_W'(COUNT_DROP);
        end
        ADDR_CMD_ARG0: reg_sel = REG_CMD_ARG0;
        ADDR_CMD_ARG1: reg_sel = REG_CMD_ARG1;
        ADDR_CMD_ARG2: reg_sel = REG_CMD_ARG2;
        ADDR_CMD_ARG3: reg_sel = REG_CMD_ARG3;
        ADDR_CMD: reg_sel = REG_CMD;
        ADDR_CMD_STATUS: reg_sel = REG_CMD_STATUS;
        ADDR_CMD_CPL: reg_sel = REG_CMD_CPL;
        default: reg_sel = REG_NONE;
      endcase
    end else if (in_block(addr_r, BASE_PORT, SIZE_PORT_LOG2)) begin
      reg_sel   = REG_PORT;
      reg_index = REG_INDEX_W'(addr_r[2+:PORT_W]);
    end else if (in_block(addr_r, BASE_NODE, SIZE_NODE_LOG2)) begin
      reg_sel   = REG_NODE;
      reg_index = REG_INDEX_W'(addr_r[2+:NODE_W]);
    end else if (in_block(addr_r, BASE_PRIO, SIZE_PRIO_LOG2)) begin
      reg_index = REG_INDEX_W'(addr_r[5+:PRIO_W]);
      case (addr_r[4:2])
        PRIO_WORD_MAP: reg_sel = REG_PRIO_MAP;
        PRIO_WORD_PG_LIMIT: reg_sel = REG_PG_LIMIT;
        PRIO_WORD_XOFF: reg_sel = REG_XOFF;
        PRIO_WORD_XON: reg_sel = REG_XON;
        PRIO_WORD_HEADROOM: reg_sel = REG_HEADROOM;
        default: reg_sel = REG_NONE;
      endcase
    end else if (in_block(addr_r, BASE_POOL, SIZE_POOL_LOG2)) begin
      reg_sel   = REG_POOL_SIZE;
      reg_index = REG_INDEX_W'(addr_r[2+:POOL_W]);
    end else if (in_block(addr_r, BASE_PROFILE, SIZE_PROFILE_LOG2)) begin
      reg_sel   = REG_ALPHA;
      reg_index = REG_INDEX_W'(addr_r[2+:PROFILE_W]);
    end else if (in_block(addr_r, BASE_PORT_SPEED, SIZE_PORT_SPEED_LOG2)) begin
      reg_sel = REG_WINDOW;
      win_sel = WIN_PORT_SPEED;
    end else if (in_block(addr_r, BASE_WRED, SIZE_WRED_LOG2)) begin
      reg_sel = REG_WINDOW;
      win_sel = WIN_WRED;
    end else if (in_block(addr_r, BASE_MCAST_QUEUE, SIZE_MCAST_QUEUE_LOG2)) begin
      reg_sel = REG_WINDOW;
      win_sel = WIN_MCAST_QUEUE;
    end else if (in_block(addr_r, BASE_GROUP_WINDOW, SIZE_GROUP_WINDOW_LOG2)) begin
      reg_sel = REG_WINDOW;
      win_sel = WIN_GROUP;
    end else if (in_block(addr_r, BASE_STATS_WINDOW, SIZE_STATS_WINDOW_LOG2)) begin
      reg_sel = REG_WINDOW;
      win_sel = WIN_STATS;
    end else if (in_block(addr_r, BASE_SHAPER, SIZE_SHAPER_LOG2)) begin
      reg_sel = REG_WINDOW;
      win_sel = WIN_SHAPER;
    end
  end

  // Access checks
  assign read_only = reg_sel inside {REG_ID, REG_VERSION, REG_BUILD_SIZES, REG_BUILD_FEATURES,
                                     REG_STATUS, REG_CMD_STATUS, REG_CMD_CPL};

  always_comb begin
    write_error = !full_strobe_r || read_only;
    if (reg_sel == REG_ALPHA && wdata_r[ALPHA_W-1:0] > ALPHA_RESET) begin
      write_error = 1'b1;
    end
    if (reg_sel == REG_CMD && cmd_full) begin
      write_error = 1'b1;
    end
  end

  assign access_error = reg_sel == REG_NONE || (write_r && write_error);

  // Read data
  always_comb begin
    read_value = '0;
    case (reg_sel)
      REG_ID: read_value = ID_VALUE;
      REG_VERSION: read_value = VERSION_VALUE;
      REG_BUILD_SIZES: read_value = {16'(NUM_CELLS), 16'(NUM_QUEUES)};
      REG_BUILD_FEATURES: begin
        read_value = {8'd0, 8'(NUM_CLASSES), 8'(NUM_PORTS), 5'd0, MCAST_EN, WRED_EN, PFC_EN};
      end
      REG_STATUS: read_value = {1'b0, i_free_cells, 15'd0, i_init_done};
      REG_CTRL: read_value = DATA_W32'(cfg_r.enable);
      REG_IRQ_STATUS: read_value = DATA_W32'(irq_status_r);
      REG_IRQ_ENABLE: read_value = DATA_W32'(irq_enable_r);
      REG_COUNT: begin
        for (int i = 0; i < NUM_COUNTERS; i++) begin
          if (reg_index == REG_INDEX_W'(i)) read_value = count_r[i];
        end
      end
      REG_CMD_ARG0: read_value = cmd_arg0_r;
      REG_CMD_ARG1: read_value = cmd_arg1_r;
      REG_CMD_ARG2: read_value = cmd_arg2_r;
      REG_CMD_ARG3: read_value = cmd_arg3_r;
      REG_CMD_STATUS: begin
        read_value = {15'd0, cmd_full, 3'd0, cpl_count, 3'd0, cmd_pending};
      end
      REG_CMD_CPL: begin
        if (cpl_valid) begin
          read_value = {1'b1, 7'd0, cpl_tag, 4'd0, cpl_opcode, 4'd0, cpl_status};
        end
      end
      REG_PORT: begin
        read_value = {
          16'd0,
          cfg_r.port[reg_index[PORT_W-1:0]].overhead,
          7'd0,
          cfg_r.port[reg_index[PORT_W-1:0]].enable
        };
      end
      REG_NODE: begin
        read_value = {15'd0, cfg_r.node[reg_index].strict, cfg_r.node[reg_index].quantum};
      end
      REG_PRIO_MAP: begin
        read_value = {
          23'd0,
          cfg_r.prio[reg_index[PRIO_W-1:0]].lossless,
          6'd0,
          cfg_r.prio[reg_index[PRIO_W-1:0]].pool
        };
      end
      REG_PG_LIMIT: read_value = DATA_W32'(cfg_r.prio[reg_index[PRIO_W-1:0]].pg_limit);
      REG_XOFF: read_value = DATA_W32'(cfg_r.prio[reg_index[PRIO_W-1:0]].xoff);
      REG_XON: read_value = DATA_W32'(cfg_r.prio[reg_index[PRIO_W-1:0]].xon);
      REG_HEADROOM: read_value = DATA_W32'(cfg_r.prio[reg_index[PRIO_W-1:0]].headroom);
      REG_POOL_SIZE: read_value = DATA_W32'(cfg_r.pool_size[reg_index[POOL_W-1:0]]);
      REG_ALPHA: read_value = DATA_W32'(cfg_r.alpha[reg_index[PROFILE_W-1:0]]);
      default: read_value = '0;
    endcase
  end

  // Register writes
  always_comb begin
    cfg_nxt        = cfg_r;
    irq_enable_nxt = irq_enable_r;
    cmd_arg0_nxt   = cmd_arg0_r;
    cmd_arg1_nxt   = cmd_arg1_r;
    cmd_arg2_nxt   = cmd_arg2_r;
    cmd_arg3_nxt   = cmd_arg3_r;
    irq_clear      = '0;
    count_clear    = '0;
    cmd_push       = 1'b0;

    if (write_commit) begin
      case (reg_sel)
        REG_CTRL:       cfg_nxt.enable = wdata_r[0];
        REG_IRQ_STATUS: irq_clear = wdata_r[NUM_IRQS-1:0];
        REG_IRQ_ENABLE: irq_enable_nxt = wdata_r[NUM_IRQS-1:0];
        REG_COUNT: begin
          for (int i = 0; i < NUM_COUNTERS; i++) begin
            count_clear[i] = reg_index == REG_INDEX_W'(i);
          end
        end
        REG_CMD_ARG0:   cmd_arg0_nxt = wdata_r;
        REG_CMD_ARG1:   cmd_arg1_nxt = wdata_r & ARG1_MASK;
        REG_CMD_ARG2:   cmd_arg2_nxt = wdata_r & ARG2_MASK;
        REG_CMD_ARG3:   cmd_arg3_nxt = wdata_r & ARG3_MASK;
        REG_CMD:        cmd_push = 1'b1;
        REG_PORT: begin
          cfg_nxt.port[reg_index[PORT_W-1:0]].enable   = wdata_r[0];
          cfg_nxt.port[reg_index[PORT_W-1:0]].overhead = wdata_r[8+:OVERHEAD_W];
        end
        REG_NODE: begin
          cfg_nxt.node[reg_index].quantum = wdata_r[QUANTUM_W-1:0];
          cfg_nxt.node[reg_index].strict  = wdata_r[16];
        end
        REG_PRIO_MAP: begin
          cfg_nxt.prio[reg_index[PRIO_W-1:0]].pool     = wdata_r[POOL_W-1:0];
          cfg_nxt.prio[reg_index[PRIO_W-1:0]].lossless = wdata_r[8];
        end
        REG_PG_LIMIT:   cfg_nxt.prio[reg_index[PRIO_W-1:0]].pg_limit = wdata_r[CELL_CNT_W-1:0];
        REG_XOFF:       cfg_nxt.prio[reg_index[PRIO_W-1:0]].xoff = wdata_r[CELL_CNT_W-1:0];
        REG_XON:        cfg_nxt.prio[reg_index[PRIO_W-1:0]].xon = wdata_r[CELL_CNT_W-1:0];
        REG_HEADROOM:   cfg_nxt.prio[reg_index[PRIO_W-1:0]].headroom = wdata_r[CELL_CNT_W-1:0];
        REG_POOL_SIZE:  cfg_nxt.pool_size[reg_index[POOL_W-1:0]] = wdata_r[CELL_CNT_W-1:0];
        REG_ALPHA:      cfg_nxt.alpha[reg_index[PROFILE_W-1:0]] = wdata_r[ALPHA_W-1:0];
        default:        ;
      endcase
    end
  end

  // Interrupts and error counters
  assign count_event[COUNT_LEN_ERROR]      = events_r.len_error;
  assign count_event[COUNT_HEADROOM_FAULT] = events_r.headroom_fault;
  assign count_event[COUNT_DROP]           = events_r.drop;

  always_comb begin
    irq_set                     = '0;
    irq_set[IRQ_CMD_DONE]       = cmd_done;
    irq_set[IRQ_CMD_ERROR]      = cmd_error;
    irq_set[IRQ_LEN_ERROR]      = events_r.len_error;
    irq_set[IRQ_HEADROOM_FAULT] = events_r.headroom_fault;

    // New events win over a clear in the same cycle
    irq_status_nxt              = (irq_status_r & ~irq_clear) | irq_set;
    irq_nxt                     = |(irq_status_nxt & irq_enable_nxt);
  end

  always_comb begin
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (count_clear[i]) begin
        count_nxt[i] = COUNTER_W'(count_event[i]);
      end else if (count_event[i] && count_r[i] != '1) begin
        count_nxt[i] = count_r[i] + 1'b1;
      end else begin
        count_nxt[i] = count_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r        <= CFG_RESET;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
      count_r      <= '0;
      cmd_arg0_r   <= '0;
      cmd_arg1_r   <= '0;
      cmd_arg2_r   <= '0;
      cmd_arg3_r   <= '0;
      events_r     <= '0;
    end else begin
      cfg_r        <= cfg_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= irq_nxt;
      count_r      <= count_nxt;
      cmd_arg0_r   <= cmd_arg0_nxt;
      cmd_arg1_r   <= cmd_arg1_nxt;
      cmd_arg2_r   <= cmd_arg2_nxt;
      cmd_arg3_r   <= cmd_arg3_nxt;
      events_r     <= i_events;
    end
  end

  assign o_cfg = cfg_r;
  assign o_irq = irq_r;

`ifndef SYNTHESIS
  a_irq_follows_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter_checks
    a_counter_saturates :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[i] == '1 && !count_clear[i] |=> count_r[i] == '1);
  end

  for (genvar r = 0; r < NUM_PROFILES; r++) begin : g_alpha_checks
    a_alpha_code_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg.alpha[r] <= ALPHA_RESET);
  end
`endif

endmodule
