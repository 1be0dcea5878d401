// Unit testbench of the register block and the command queue
module tb_csr;
  import gtm_pkg::*;

  localparam int NUM_QUEUES = 4096;
  localparam int NUM_CELLS = 16384;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int INIT_CYCLES = 300;
  localparam int CMD_DEPTH = 16;
  localparam int CPL_DEPTH = 16;

  // Register map, as the specification gives it
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_VERSION = 16'h0004;
  localparam logic [15:0] A_BUILD_SIZES = 16'h0008;
  localparam logic [15:0] A_BUILD_FEATURES = 16'h000C;
  localparam logic [15:0] A_STATUS = 16'h0010;
  localparam logic [15:0] A_CTRL = 16'h0014;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] A_LEN_ERROR_COUNT = 16'h0040;
  localparam logic [15:0] A_HEADROOM_FAULT_COUNT = 16'h0044;
  localparam logic [15:0] A_DROP_COUNT = 16'h0048;
  localparam logic [15:0] A_CMD_ARG0 = 16'h0080;
  localparam logic [15:0] A_CMD_ARG1 = 16'h0084;
  localparam logic [15:0] A_CMD_ARG2 = 16'h0088;
  localparam logic [15:0] A_CMD_ARG3 = 16'h008C;
  localparam logic [15:0] A_CMD = 16'h0090;
  localparam logic [15:0] A_CMD_STATUS = 16'h0094;
  localparam logic [15:0] A_CMD_CPL = 16'h0098;

  localparam int OP_NOP = 0;
  localparam int OP_CREATE = 1;
  localparam int OP_MODIFY = 2;
  localparam int OP_DELETE = 3;
  localparam int OP_FLUSH = 4;
  localparam int OP_MOVE = 5;
  localparam int OP_SET_SHAPER = 6;

  localparam int ST_OK = 0;
  localparam int ST_BAD_OPCODE = 1;
  localparam int ST_UNSUPPORTED = 2;
  localparam int ST_BAD_QUEUE = 3;
  localparam int ST_BAD_PORT = 4;
  localparam int ST_BAD_CLASS = 5;
  localparam int ST_BAD_QUANTUM = 6;
  localparam int ST_BAD_PROFILE = 7;
  localparam int ST_QUEUE_LIVE = 8;
  localparam int ST_QUEUE_NOT_LIVE = 9;
  localparam int ST_BAD_RATE = 10;
  localparam int ST_BAD_BURST = 11;
  localparam int ST_PORT_DISABLED = 12;

  typedef enum {
    K_UNMAPPED,
    K_WINDOW,
    K_CONST,
    K_RW,
    K_SPECIAL
  } kind_e;

  typedef struct {
    kind_e       kind;
    logic [31:0] mask;
    logic [31:0] reset;
  } reg_info_t;

  // One step of a command at the unit ports, in the order they must come
  typedef enum {
    STEP_SCHED,
    STEP_ADM,
    STEP_SHAPER,
    STEP_BARRIER
  } step_kind_e;

  typedef struct {
    step_kind_e  kind;
    qcfg_t       qcfg;
    shaper_cfg_t shaper;
    enq_t        barrier;
  } step_t;

  typedef struct {
    int          opcode;
    int          tag;
    logic [31:0] arg0;
    logic [31:0] arg1;
    logic [31:0] arg2;
    logic [31:0] arg3;
  } cmd_t;

  // Clock, reset and the device
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic             psel = 1'b0;
  logic             penable = 1'b0;
  logic             pwrite = 1'b0;
  logic      [15:0] paddr = '0;
  logic      [31:0] pwdata = '0;
  logic      [ 3:0] pstrb = '0;
  logic      [ 2:0] pprot = '0;
  logic      [31:0] prdata;
  logic             pready;
  logic             pslverr;
  logic             irq;

  cfg_t             cfg;
  logic             init_done = 1'b0;
  events_t          events = '0;
  cell_cnt_t        free_cells = '0;

  logic             qcfg_adm_valid;
  qcfg_t            qcfg_adm;
  logic             qcfg_adm_ready = 1'b0;
  logic             qcfg_sched_valid;
  qcfg_t            qcfg_sched;
  logic             qcfg_sched_ready = 1'b0;
  logic             barrier_valid;
  enq_t             barrier;
  logic             barrier_ready = 1'b0;
  logic             barrier_done = 1'b0;
  logic             shaper_cfg_valid;
  shaper_cfg_t      shaper_cfg;
  logic             shaper_cfg_ready = 1'b0;
  logic [NUM_WINDOWS-1:0] win_valid;
  win_req_t         win_req;
  logic [NUM_WINDOWS-1:0] win_ready = '0;
  win_rsp_t [NUM_WINDOWS-1:0] win_rsp = '0;

  gtm_csr #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_CELLS (NUM_CELLS)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .i_pstrb           (pstrb),
      .i_pprot           (pprot),
      .o_prdata          (prdata),
      .o_pready          (pready),
      .o_pslverr         (pslverr),
      .o_irq             (irq),
      .o_cfg             (cfg),
      .i_init_done       (init_done),
      .i_events          (events),
      .i_free_cells      (free_cells),
      .o_qcfg_adm_valid  (qcfg_adm_valid),
      .o_qcfg_adm        (qcfg_adm),
      .i_qcfg_adm_ready  (qcfg_adm_ready),
      .o_qcfg_sched_valid(qcfg_sched_valid),
      .o_qcfg_sched      (qcfg_sched),
      .i_qcfg_sched_ready(qcfg_sched_ready),
      .o_barrier_valid   (barrier_valid),
      .o_barrier         (barrier),
      .i_barrier_ready   (barrier_ready),
      .i_barrier_done    (barrier_done),
      .o_shaper_cfg_valid(shaper_cfg_valid),
      .o_shaper_cfg      (shaper_cfg),
      .i_shaper_cfg_ready(shaper_cfg_ready),
      .o_win_valid       (win_valid),
      .o_win_req         (win_req),
      .i_win_ready       (win_ready),
      .i_win_rsp         (win_rsp)
  );

  // Register windows: a store per address that answers after 0 to 4 cycles
  function automatic int window_of(logic [15:0] addr);
    if (addr >= 16'h0140 && addr <= 16'h017F) return WIN_PORT_SPEED;
    if (addr >= 16'h0600 && addr <= 16'h06FF) return WIN_WRED;
    if (addr >= 16'h0800 && addr <= 16'h09FF) return WIN_MCAST_QUEUE;
    if (addr >= 16'h0A00 && addr <= 16'h0A3F) return WIN_GROUP;
    if (addr >= 16'h0C00 && addr <= 16'h0C3F) return WIN_STATS;
    if (addr >= 16'h1000 && addr <= 16'h1FFF) return WIN_SHAPER;
    return -1;
  endfunction

  logic [31:0] win_store[logic [15:0]];
  int win_delay = -1;
  int win_index;
  win_req_t win_held;

  always @(negedge clk) begin
    win_ready = '0;
    win_rsp   = '0;
    if (!rst_n) begin
      win_store.delete();
      win_delay = -1;
    end else begin
      if (win_valid != '0) begin
        if (!$onehot(win_valid) || win_delay >= 0) fail("window request not one-hot or overlapping");
        win_index = $clog2(win_valid);
        if (window_of(win_req.addr) != win_index)
          fail($sformatf("access to %h went to window %0d", win_req.addr, win_index));
        win_held  = win_req;
        win_delay = $urandom_range(4, 0);
      end
      if (win_delay == 0) begin
        win_ready[win_index] = 1'b1;
        win_rsp[win_index].error = 1'b0;
        win_rsp[win_index].rdata = win_store.exists(win_held.addr) ? win_store[win_held.addr] : 0;
        if (win_held.write) win_store[win_held.addr] = win_held.wdata;
      end
      if (win_delay >= 0) win_delay--;
    end
  end

  // Bookkeeping
  int errors = 0;
  int cycles = 0;
  int accesses = 0;
  int access_cycles = 0;
  int slverrs = 0;
  int commands = 0;
  int completions = 0;
  int sched_writes = 0;
  int adm_writes = 0;
  int shaper_writes = 0;
  int event_count[3];
  logic [31:0] model[logic [15:0]];
  bit live[int];
  int node_port[int];
  int node_class[int];
  int cpl_model[$];
  step_t steps[$];
  int barrier_writes = 0;
  int done_delay = -1;
  int ready_percent = 60;
  logic [3:0] irq_model = '0;
  int pulse_phase = -1;
  int pending_writes;

  task automatic fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycles, message);
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // Address map of the specification
  function automatic reg_info_t info(logic [15:0] addr);
    reg_info_t r;
    int offset;
    r.kind  = K_UNMAPPED;
    r.mask  = '0;
    r.reset = '0;
    if (addr[1:0] != 0) return r;
    if (window_of(addr) >= 0) begin
      r.kind = K_WINDOW;
      r.mask = 32'hFFFF_FFFF;
      return r;
    end
    case (addr)
      A_ID: begin
        r.kind  = K_CONST;
        r.reset = 32'h4754_4D31;
      end
      A_VERSION: begin
        r.kind  = K_CONST;
        r.reset = 32'h0001_0000;
      end
      A_BUILD_SIZES: begin
        r.kind  = K_CONST;
        r.reset = (NUM_CELLS << 16) | NUM_QUEUES;
      end
      A_BUILD_FEATURES: begin
        r.kind  = K_CONST;
        r.reset = 32'h0008_1007;
      end
      A_CTRL: begin
        r.kind = K_RW;
        r.mask = 32'h1;
      end
      A_IRQ_ENABLE: begin
        r.kind = K_RW;
        r.mask = 32'hF;
      end
      A_CMD_ARG0: begin
        r.kind = K_RW;
        r.mask = 32'hFFFF_FFFF;
      end
      A_CMD_ARG1: begin
        r.kind = K_RW;
        r.mask = 32'h03FF_FFFF;
      end
      A_CMD_ARG2: begin
        r.kind = K_RW;
        r.mask = 32'h3FFF_FFFF;
      end
      A_CMD_ARG3: begin
        r.kind = K_RW;
        r.mask = 32'h01FF_FFFF;
      end
      A_STATUS, A_IRQ_STATUS, A_LEN_ERROR_COUNT, A_HEADROOM_FAULT_COUNT, A_DROP_COUNT, A_CMD,
          A_CMD_STATUS, A_CMD_CPL:
      r.kind = K_SPECIAL;
      default: ;
    endcase
    if (addr >= 16'h0100 && addr <= 16'h013C) begin
      r.kind  = K_RW;
      r.mask  = 32'h0000_FF01;
      r.reset = 32'h0000_1400;
    end else if (addr >= 16'h0200 && addr <= 16'h03FC) begin
      r.kind  = K_RW;
      r.mask  = 32'h0001_FFFF;
      r.reset = 32'h0000_2400;
    end else if (addr >= 16'h0400 && addr <= 16'h04FF) begin
      offset = addr & 16'h1F;
      if (offset == 0) begin
        r.kind = K_RW;
        r.mask = 32'h0000_0103;
      end else if (offset <= 16'h10) begin
        r.kind  = K_RW;
        r.mask  = 32'h0000_7FFF;
        r.reset = offset == 16'h10 ? 0 : NUM_CELLS;
      end
    end else if (addr >= 16'h0500 && addr <= 16'h050C) begin
      r.kind  = K_RW;
      r.mask  = 32'h0000_7FFF;
      r.reset = addr == 16'h0500 ? NUM_CELLS : 0;
    end else if (addr >= 16'h0580 && addr <= 16'h059C) begin
      r.kind  = K_RW;
      r.mask  = 32'h0000_000F;
      r.reset = 9;
    end
    return r;
  endfunction

  // APB master. Every task starts and ends at a falling edge.
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits = 0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = strb;
    pprot   = 3'($urandom);
    if (pulse_phase == 0) events = '1;
    @(negedge clk);
    penable = 1'b1;
    events  = pulse_phase == 1 ? '1 : '0;
    while (!pready) begin
      waits++;
      @(negedge clk);
    end
    events = pulse_phase == 2 ? '1 : '0;
    rdata = prdata;
    err = pslverr;
    if (window_of(addr) >= 0 && addr[1:0] == 2'b00 && !(write && strb != 4'hF)) begin
      if (waits < 2) fail($sformatf("window access to %h took %0d wait states", addr, waits));
    end else if (waits != 1) begin
      fail($sformatf("access to %h took %0d wait states", addr, waits));
    end
    accesses++;
    access_cycles += waits + 2;
    if (err) slverrs++;
    if (err && rdata != 0) fail($sformatf("read data %h with an error at %h", rdata, addr));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    if (pulse_phase >= 0) events = '0;
    if ($urandom_range(1, 0) == 1) @(negedge clk);
  endtask

  // A transfer set up in reset. Its first access cycle must end it with an
  // error, in reset or, with end_reset, in the first cycle after reset.
  task automatic refused_in_reset(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                                  input bit end_reset);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    if (end_reset) rst_n = 1'b1;
    if (pready !== 1'b1 || pslverr !== 1'b1 || prdata !== '0)
      fail($sformatf("transfer to %h in reset ended with o_pready %b, o_pslverr %b, o_prdata %h", addr,
                     pready, pslverr, prdata));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic idle(int n);
    psel    = 1'b0;
    penable = 1'b0;
    repeat (n) @(negedge clk);
  endtask

  task automatic write_ok(logic [15:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
    if (err) fail($sformatf("write to %h refused", addr));
  endtask

  task automatic read_reg(logic [15:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, '0, 4'h0, data, err);
    if (err) fail($sformatf("read of %h refused", addr));
  endtask

  task automatic expect_read(logic [15:0] addr, logic [31:0] expected);
    logic [31:0] data;
    read_reg(addr, data);
    if (data !== expected) fail($sformatf("read %h = %h, expected %h", addr, data, expected));
  endtask

  // Settings of the model as seen on o_cfg
  task automatic check_cfg();
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [31:0] value = model[16'h0100+16'(4*p)];
      if (cfg.port[p].enable !== value[0] || cfg.port[p].overhead !== value[15:8])
        fail($sformatf("o_cfg port %0d differs", p));
    end
    for (int n = 0; n < NUM_NODES; n++) begin
      logic [31:0] value = model[16'h0200+16'(4*n)];
      if (cfg.node[n].quantum !== value[15:0] || cfg.node[n].strict !== value[16])
        fail($sformatf("o_cfg node %0d differs", n));
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [15:0] base = 16'h0400 + 16'(32 * c);
      if (cfg.prio[c].pool !== model[base][1:0] || cfg.prio[c].lossless !== model[base][8]
          || cfg.prio[c].pg_limit !== model[base+4][14:0]
          || cfg.prio[c].xoff !== model[base+8][14:0] || cfg.prio[c].xon !== model[base+12][14:0]
          || cfg.prio[c].headroom !== model[base+16][14:0])
        fail($sformatf("o_cfg priority %0d differs", c));
    end
    for (int k = 0; k < NUM_POOLS; k++) begin
      if (cfg.pool_size[k] !== model[16'h0500+16'(4*k)][14:0])
        fail($sformatf("o_cfg pool %0d differs", k));
    end
    for (int r = 0; r < NUM_PROFILES; r++) begin
      if (cfg.alpha[r] !== model[16'h0580+16'(4*r)][3:0])
        fail($sformatf("o_cfg profile %0d differs", r));
    end
    if (cfg.enable !== model[A_CTRL][0]) fail("o_cfg enable differs");
  endtask

  // Every mapped register read against the model
  task automatic sweep();
    for (int a = 0; a < 16'h0600; a += 4) begin
      reg_info_t r = info(16'(a));
      if (r.kind inside {K_RW, K_WINDOW}) expect_read(16'(a), model[16'(a)]);
      else if (r.kind == K_CONST) expect_read(16'(a), r.reset);
    end
  endtask

  // Queue settings handshakes, checked against the command model
  always @(negedge clk) begin
    if (rst_n) begin
      qcfg_sched_ready = $urandom_range(99, 0) < ready_percent;
      qcfg_adm_ready   = $urandom_range(99, 0) < ready_percent;
      shaper_cfg_ready = $urandom_range(99, 0) < ready_percent;
      barrier_ready    = $urandom_range(99, 0) < ready_percent;
      barrier_done     = done_delay == 0;
      if (done_delay >= 0) done_delay--;
      if (shaper_cfg_valid && shaper_cfg_ready) begin
        shaper_writes++;
        check_step(STEP_SHAPER, "shaper setting", shaper_cfg);
      end
      if (qcfg_sched_valid && qcfg_sched_ready) begin
        sched_writes++;
        check_step(STEP_SCHED, "scheduler setting", qcfg_sched);
      end
      if (qcfg_adm_valid && qcfg_adm_ready) begin
        adm_writes++;
        check_step(STEP_ADM, "admission setting", qcfg_adm);
      end
      if (barrier_valid && barrier_ready) begin
        barrier_writes++;
        check_step(STEP_BARRIER, "barrier", barrier);
        done_delay = $urandom_range(40, 1);
      end
    end else begin
      done_delay   = -1;
      barrier_done = 1'b0;
    end
  end

  // The next expected step must be of this kind and carry this record
  task automatic check_step(step_kind_e kind, string name, logic [127:0] seen);
    logic [127:0] expected;
    if (steps.size() == 0 || steps[0].kind != kind) begin
      fail($sformatf("unexpected %s %h", name, seen));
      return;
    end
    case (kind)
      STEP_SCHED, STEP_ADM: expected = 128'(steps[0].qcfg);
      STEP_SHAPER: expected = 128'(steps[0].shaper);
      default: expected = 128'(steps[0].barrier);
    endcase
    if (seen !== expected) fail($sformatf("%s %h, expected %h", name, seen, expected));
    void'(steps.pop_front());
  endtask

  // Command model
  function automatic int cmd_status(cmd_t c);
    int qid = int'(c.arg0[15:0]);
    int port = int'(c.arg0[23:16]);
    int cls = int'(c.arg0[31:24]);
    int quantum = int'(c.arg1[15:0]);
    int profile = int'(c.arg1[23:16]);
    int target = int'(c.arg1[25:24]);
    bit create = c.opcode == OP_CREATE;
    if (c.opcode > OP_SET_SHAPER) return ST_BAD_OPCODE;
    if (c.opcode == OP_SET_SHAPER) begin
      if (target == SHAPE_QUEUE && qid >= NUM_QUEUES) return ST_BAD_QUEUE;
      if (target != SHAPE_QUEUE && port >= NUM_PORTS) return ST_BAD_PORT;
      if ((target == SHAPE_CIR || target == SHAPE_EIR) && cls >= NUM_CLASSES) return ST_BAD_CLASS;
      if (c.arg3[24] && c.arg2[29:0] < 4096) return ST_BAD_RATE;
      if (c.arg3[24] && c.arg3[23:0] == 0) return ST_BAD_BURST;
      return ST_OK;
    end
    if (c.opcode inside {OP_DELETE, OP_FLUSH, OP_MOVE}) begin
      if (qid >= NUM_QUEUES) return ST_BAD_QUEUE;
      if (c.opcode == OP_MOVE && port >= NUM_PORTS) return ST_BAD_PORT;
      if (c.opcode == OP_MOVE && cls >= NUM_CLASSES) return ST_BAD_CLASS;
      if (!live.exists(qid)) return ST_QUEUE_NOT_LIVE;
      if (c.opcode == OP_MOVE && !model[16'h0100+16'(4*port)][0]) return ST_PORT_DISABLED;
      return ST_OK;
    end
    if (c.opcode == OP_NOP) return ST_OK;
    if (qid >= NUM_QUEUES) return ST_BAD_QUEUE;
    if (create && port >= NUM_PORTS) return ST_BAD_PORT;
    if (create && cls >= NUM_CLASSES) return ST_BAD_CLASS;
    if (quantum == 0) return ST_BAD_QUANTUM;
    if (profile >= NUM_PROFILES) return ST_BAD_PROFILE;
    if (create && live.exists(qid)) return ST_QUEUE_LIVE;
    if (!create && !live.exists(qid)) return ST_QUEUE_NOT_LIVE;
    return ST_OK;
  endfunction

  // Commands run in order, so the model applies each at its push
  task automatic model_command(cmd_t c);
    int status = cmd_status(c);
    int qid = int'(c.arg0[15:0]);
    qcfg_t q;
    if (status == ST_OK && (c.opcode == OP_CREATE || c.opcode == OP_MODIFY)) begin
      if (c.opcode == OP_CREATE) begin
        live[qid]       = 1'b1;
        node_port[qid]  = int'(c.arg0[23:16]);
        node_class[qid] = int'(c.arg0[31:24]);
      end
      q.qid     = qid_t'(qid);
      q.enable  = 1'b1;
      q.port    = port_t'(node_port[qid]);
      q.cls     = class_t'(node_class[qid]);
      q.quantum = c.arg1[15:0];
      q.profile = c.arg1[18:16];
      steps.push_back('{kind: STEP_SCHED, qcfg: q, shaper: '0, barrier: '0});
      steps.push_back('{kind: STEP_ADM, qcfg: q, shaper: '0, barrier: '0});
    end
    if (status == ST_OK && c.opcode inside {OP_DELETE, OP_FLUSH, OP_MOVE}) begin
      automatic enq_t b = '0;
      if (c.opcode == OP_MOVE) begin
        node_port[qid]  = int'(c.arg0[23:16]);
        node_class[qid] = int'(c.arg0[31:24]);
      end
      q.qid     = qid_t'(qid);
      q.enable  = c.opcode != OP_DELETE;
      q.port    = port_t'(node_port[qid]);
      q.cls     = class_t'(node_class[qid]);
      q.quantum = c.arg1[15:0];
      q.profile = c.arg1[18:16];
      b.op      = c.opcode == OP_DELETE ? ENQ_DELETE : c.opcode == OP_MOVE ? ENQ_MOVE : ENQ_FLUSH;
      b.qid     = qid_t'(qid);
      b.port    = q.port;
      b.cls     = q.cls;
      b.tag     = 8'(c.tag);
      if (c.opcode == OP_DELETE) steps.push_back('{kind: STEP_ADM, qcfg: q, shaper: '0, barrier: '0});
      steps.push_back('{kind: STEP_BARRIER, qcfg: '0, shaper: '0, barrier: b});
      if (c.opcode == OP_DELETE) begin
        steps.push_back('{kind: STEP_SCHED, qcfg: q, shaper: '0, barrier: '0});
        live.delete(qid);
      end
    end
    if (status == ST_OK && c.opcode == OP_SET_SHAPER) begin
      automatic shaper_cfg_t s;
      s.target = shape_target_e'(c.arg1[25:24]);
      case (s.target)
        SHAPE_QUEUE: s.index = qid_t'(qid);
        SHAPE_PORT:  s.index = qid_t'(c.arg0[19:16]);
        default:     s.index = qid_t'({c.arg0[19:16], c.arg0[26:24]});
      endcase
      s.shaped = c.arg3[24];
      s.rate   = c.arg2[29:0];
      s.burst  = c.arg3[23:0];
      steps.push_back('{kind: STEP_SHAPER, qcfg: '0, shaper: s, barrier: '0});
    end
    irq_model[0] = 1'b1;
    if (status != ST_OK) irq_model[1] = 1'b1;
    cpl_model.push_back({1'b1, 7'd0, 8'(c.tag), 4'd0, 4'(c.opcode), 4'd0, 4'(status)});
    commands++;
  endtask

  task automatic push_command(cmd_t c, bit expect_refused);
    logic [31:0] rdata;
    bit err;
    write_ok(A_CMD_ARG0, c.arg0);
    write_ok(A_CMD_ARG1, c.arg1);
    write_ok(A_CMD_ARG2, c.arg2);
    write_ok(A_CMD_ARG3, c.arg3);
    model[A_CMD_ARG0] = c.arg0;
    model[A_CMD_ARG1] = c.arg1 & 32'h03FF_FFFF;
    model[A_CMD_ARG2] = c.arg2 & 32'h3FFF_FFFF;
    model[A_CMD_ARG3] = c.arg3 & 32'h01FF_FFFF;
    apb(1'b1, A_CMD, {$urandom} & 32'hFFFF_00F0 | (c.tag << 8) | c.opcode, 4'hF, rdata, err);
    if (err != expect_refused)
      fail($sformatf(
           "push %s, expected %s", err ? "refused" : "taken", expect_refused ? "refused" : "taken"
           ));
    if (!err) model_command(c);
  endtask

  function automatic cmd_t random_command(int queue_span);
    cmd_t c;
    int   pick = $urandom_range(99, 0);
    c.opcode = pick < 40 ? OP_CREATE : pick < 75 ? OP_MODIFY : pick < 80 ? OP_NOP :
        pick < 92 ? $urandom_range(6, 3) : $urandom_range(15, 7);
    c.tag = $urandom_range(255, 0);
    c.arg0[15:0] = $urandom_range(99, 0) < 5 ? 16'($urandom_range(65535, NUM_QUEUES)) :
        16'($urandom_range(queue_span - 1, 0));
    c.arg0[23:16] = $urandom_range(99, 0) < 5 ? 8'($urandom_range(255, 16)) :
        8'($urandom_range(15, 0));
    c.arg0[31:24] = $urandom_range(99, 0) < 5 ? 8'($urandom_range(255, 8)) :
        8'($urandom_range(7, 0));
    c.arg1[15:0] = $urandom_range(99, 0) < 5 ? 16'd0 : 16'($urandom_range(65535, 1));
    c.arg1[23:16] = $urandom_range(99, 0) < 5 ? 8'($urandom_range(255, 8)) :
        8'($urandom_range(7, 0));
    c.arg1[31:24] = 8'($urandom);
    c.arg2 = $urandom_range(99, 0) < 10 ? $urandom_range(4096, 0) : $urandom;
    c.arg3 = $urandom;
    if ($urandom_range(99, 0) < 10) c.arg3[23:0] = '0;
    return c;
  endfunction

  task automatic pop_completion();
    logic [31:0] data;
    read_reg(A_CMD_CPL, data);
    if (cpl_model.size() == 0) begin
      if (data !== 0) fail($sformatf("completion %h from an empty FIFO", data));
    end else if (data[31]) begin
      int expected = cpl_model.pop_front();
      completions++;
      if (data !== expected) fail($sformatf("completion %h, expected %h", data, expected));
    end
  endtask

  task automatic check_cmd_status(int pending, int cpl);
    logic [31:0] expected = pending | (cpl << 8) | (pending == CMD_DEPTH ? 32'h1_0000 : 0);
    expect_read(A_CMD_STATUS, expected);
  endtask

  task automatic wait_commands_idle();
    logic [31:0] data;
    int tries = 0;
    do begin
      read_reg(A_CMD_STATUS, data);
      tries++;
    end while (data[4:0] != 0 && tries < 2000);
    if (data[4:0] != 0) fail("commands never completed");
  endtask

  // Events injected for a number of cycles
  task automatic run_events(int n, int percent);
    repeat (n) begin
      events.len_error      = $urandom_range(99, 0) < percent;
      events.headroom_fault = $urandom_range(99, 0) < percent;
      events.drop           = $urandom_range(99, 0) < percent;
      event_count[0] += events.len_error;
      event_count[1] += events.headroom_fault;
      event_count[2] += events.drop;
      @(negedge clk);
    end
    events = '0;
  endtask

  // Interrupt line against the status and enable registers
  task automatic check_irq(logic [3:0] expected_status);
    logic [31:0] status;
    read_reg(A_IRQ_STATUS, status);
    if (status[3:0] !== expected_status)
      fail($sformatf("IRQ_STATUS %h, expected %h", status, expected_status));
    if (irq !== |(status[3:0] & model[A_IRQ_ENABLE][3:0]))
      fail($sformatf("o_irq %b with status %h and enable %h", irq, status, model[A_IRQ_ENABLE]));
  endtask

  initial begin
    logic [31:0] data;
    bit err;
    reg_info_t r;

    // Reset
    repeat (4) @(negedge clk);
    if (pready !== 1'b1 || irq !== 1'b0) fail("o_pready or o_irq wrong in reset");
    rst_n = 1'b1;
    free_cells = cell_cnt_t'(NUM_CELLS);

    // Model at reset
    for (int a = 0; a < 16'h2000; a += 4) begin
      r = info(16'(a));
      if (r.kind inside {K_RW, K_WINDOW}) model[16'(a)] = r.reset;
    end

    // Access in the first cycle after reset, during initialization
    expect_read(A_ID, 32'h4754_4D31);
    expect_read(A_STATUS, NUM_CELLS << 16);
    sweep();
    check_cfg();

    // Commands pushed during initialization wait, and a full queue refuses pushes
    for (int i = 0; i < CMD_DEPTH; i++) begin
      cmd_t c;
      c.opcode = OP_CREATE;
      c.tag    = i;
      c.arg0   = {8'(i % 8), 8'(i), 16'(i)};
      c.arg1   = {8'd0, 8'(i % 8), 16'(100 + i)};
      c.arg2 = '0;
      c.arg3 = '0;
      push_command(c, 1'b0);
    end
    check_cmd_status(CMD_DEPTH, 0);
    push_command(random_command(64), 1'b1);
    pop_completion();
    if (sched_writes != 0) fail("a command ran before initialization ended");
    while (cycles < INIT_CYCLES) @(negedge clk);
    init_done  = 1'b1;
    free_cells = cell_cnt_t'(NUM_CELLS - 5);
    wait_commands_idle();
    check_cmd_status(0, CPL_DEPTH);
    expect_read(A_STATUS, ((NUM_CELLS - 5) << 16) | 1);

    // Completion FIFO full holds back execution
    for (int i = 0; i < CMD_DEPTH; i++) push_command(random_command(64), 1'b0);
    idle(50);
    check_cmd_status(CMD_DEPTH, CPL_DEPTH);
    push_command(random_command(64), 1'b1);
    for (int i = 0; i < 2 * CPL_DEPTH; i++) begin
      pop_completion();
      idle(20);
    end
    check_cmd_status(0, 0);
    pop_completion();
    if (cpl_model.size() != 0) fail("completions left over");

    // Interrupts from commands
    if (irq_model != 4'b0011) fail("the command stream had no error");
    check_irq(irq_model);
    write_ok(A_IRQ_ENABLE, 32'hFFFF_FFFE);
    model[A_IRQ_ENABLE] = 32'hE;
    check_irq(irq_model);
    write_ok(A_IRQ_STATUS, 32'h1);
    check_irq(4'b0010);
    write_ok(A_IRQ_STATUS, 32'hF);
    check_irq(4'b0000);

    // Random register traffic
    for (int i = 0; i < 3000; i++) begin
      automatic logic [15:0] addr;
      automatic logic [31:0] wdata = $urandom;
      automatic logic [3:0] strb = $urandom_range(99, 0) < 85 ? 4'hF : 4'($urandom);
      automatic bit write = $urandom_range(1, 0) == 1;
      automatic bit expect_err;
      automatic int pick = $urandom_range(99, 0);
      addr = pick < 70 ? 16'($urandom_range(16'h05FF, 16'h0100)) :
          pick < 80 ? 16'($urandom_range(16'h00FF, 0)) : 16'($urandom);
      if ($urandom_range(99, 0) < 90) addr[1:0] = 2'b00;
      r = info(addr);
      if (r.kind == K_SPECIAL || addr == A_CTRL) continue;
      if (addr >= 16'h0580 && addr <= 16'h059C && $urandom_range(1, 0) == 1)
        wdata[3:0] = 4'($urandom_range(9, 0));
      apb(write, addr, wdata, strb, data, err);
      expect_err = r.kind == K_UNMAPPED || (write && (strb != 4'hF || r.kind == K_CONST
          || (addr >= 16'h0580 && addr <= 16'h059C && wdata[3:0] > 9)));
      if (err != expect_err)
        fail($sformatf(
             "%s %h strobe %h data %h: error %b, expected %b",
             write ? "write" : "read",
             addr,
             strb,
             wdata,
             err,
             expect_err
             ));
      if (!write && !err) begin
        automatic
        logic [31:0]
        expected = r.kind inside {K_RW, K_WINDOW} ? model[addr] : r.kind == K_CONST ? r.reset : 0;
        if (data !== expected) fail($sformatf("read %h = %h, expected %h", addr, data, expected));
      end
      if (write && !err && r.kind inside {K_RW, K_WINDOW}) model[addr] = wdata & r.mask;
      if (write) check_cfg();
    end
    sweep();
    check_cfg();

    // Global enable
    write_ok(A_CTRL, 32'hFFFF_FFFF);
    model[A_CTRL] = 32'h1;
    check_cfg();
    expect_read(A_CTRL, 32'h1);

    // Error counters and their interrupt bits
    write_ok(A_IRQ_ENABLE, 32'hC);
    model[A_IRQ_ENABLE] = 32'hC;
    check_irq(4'b0000);
    run_events(500, 30);
    idle(4);
    expect_read(A_LEN_ERROR_COUNT, event_count[0]);
    expect_read(A_HEADROOM_FAULT_COUNT, event_count[1]);
    expect_read(A_DROP_COUNT, event_count[2]);
    check_irq(4'b1100);
    if (irq !== 1'b1) fail("o_irq low with enabled status");
    write_ok(A_DROP_COUNT, 32'h0);
    expect_read(A_DROP_COUNT, 0);
    expect_read(A_LEN_ERROR_COUNT, event_count[0]);
    write_ok(A_IRQ_STATUS, 32'h4);
    check_irq(4'b1000);
    write_ok(A_IRQ_STATUS, 32'h8);
    check_irq(4'b0000);
    if (irq !== 1'b0) fail("o_irq high with no status");

    // A clear that meets events loses none: every event after the clear is counted
    event_count = '{0, 0, 0};
    fork
      run_events(40, 100);
      begin
        idle(10);
        write_ok(A_LEN_ERROR_COUNT, 32'h0);
      end
    join
    idle(4);
    read_reg(A_LEN_ERROR_COUNT, data);
    if (data == 0 || data > 36) fail($sformatf("count %0d after a clear under events", data));

    // Saturation, from a counter value planted near the top
    @(negedge clk);
    u_dut.u_regs.count_r[2] = 32'hFFFF_FFF0;
    run_events(40, 100);
    idle(4);
    expect_read(A_DROP_COUNT, 32'hFFFF_FFFF);
    write_ok(A_DROP_COUNT, 32'h0);
    expect_read(A_DROP_COUNT, 0);

    // One event in each phase of a clearing write: from the access phase on it survives
    write_ok(A_IRQ_ENABLE, 32'h0);
    model[A_IRQ_ENABLE] = 32'h0;
    for (int phase = 0; phase < 3; phase++) begin
      for (int i = 0; i < 3; i++) write_ok(A_LEN_ERROR_COUNT + 16'(4 * i), 32'h0);
      write_ok(A_IRQ_STATUS, 32'hF);
      idle(4);
      pulse_phase = phase;
      write_ok(A_IRQ_STATUS, 32'hC);
      pulse_phase = -1;
      idle(4);
      check_irq(phase == 0 ? 4'b0000 : 4'b1100);
      pulse_phase = phase;
      write_ok(A_DROP_COUNT, 32'h0);
      pulse_phase = -1;
      idle(4);
      expect_read(A_LEN_ERROR_COUNT, 2);
      expect_read(A_HEADROOM_FAULT_COUNT, 2);
      expect_read(A_DROP_COUNT, phase == 0 ? 0 : 1);
    end

    // Check order: a command failing every check from one onwards reports that one
    ready_percent = 100;
    for (int first = ST_BAD_QUEUE; first <= ST_QUEUE_NOT_LIVE; first++) begin
      automatic cmd_t c;
      c.opcode = first == ST_QUEUE_NOT_LIVE ? OP_MODIFY : OP_CREATE;
      c.tag = first;
      c.arg0 = {8'd2, 8'd3, 16'(1000 + first)};
      c.arg1 = {8'd0, 8'd1, 16'd64};
      c.arg2 = '0;
      c.arg3 = '0;
      if (first == ST_QUEUE_LIVE) c.arg0[15:0] = 16'd0;
      if (first <= ST_BAD_QUEUE) c.arg0[15:0] = 16'(NUM_QUEUES);
      if (first <= ST_BAD_PORT) c.arg0[23:16] = 8'd16;
      if (first <= ST_BAD_CLASS) c.arg0[31:24] = 8'd8;
      if (first <= ST_BAD_QUANTUM) c.arg1[15:0] = 16'd0;
      if (first <= ST_BAD_PROFILE) c.arg1[23:16] = 8'd8;
      if (cmd_status(c) != first)
        fail($sformatf("directed command for status %0d is wrong", first));
      push_command(c, 1'b0);
      wait_commands_idle();
      pop_completion();
    end
    for (int opcode = ST_BAD_QUEUE; opcode < 16; opcode++) begin
      automatic cmd_t c;
      c.opcode = opcode;
      c.tag = opcode;
      c.arg0 = {8'd0, 8'd0, 16'(NUM_QUEUES)};
      c.arg1 = '0;
      c.arg2 = '0;
      c.arg3 = '0;
      push_command(c, 1'b0);
    end
    wait_commands_idle();
    while (cpl_model.size() != 0) pop_completion();

    // Shaper settings of every target, with each argument check at its bound
    for (int target = 0; target < 4; target++) begin
      for (int bad = 0; bad < 8; bad++) begin
        automatic cmd_t c;
        c.opcode = OP_SET_SHAPER;
        c.tag = 16 * target + bad;
        c.arg2 = '0;
        c.arg3 = '0;
        c.arg0 = {8'd7, 8'd15, 16'(NUM_QUEUES - 1)};
        if (bad == 1) c.arg0[15:0] = 16'(NUM_QUEUES);
        if (bad == 2) c.arg0[23:16] = 8'd16;
        if (bad == 3) c.arg0[31:24] = 8'd8;
        c.arg1 = {6'd0, 2'(target), 24'($urandom)};
        c.arg2 = $urandom_range(32'h3FFF_FFFF, 4096);
        c.arg3 = {7'd0, 1'b1, 24'($urandom_range(32'hFF_FFFF, 1))};
        if (bad == 4) c.arg2 = 4095;
        if (bad == 5) c.arg2 = $urandom_range(4095, 0);
        if (bad == 6) c.arg3[23:0] = 24'd0;
        if (bad == 7) begin
          c.arg2 = 0;
          c.arg3 = 0;
        end
        push_command(c, 1'b0);
      end
      wait_commands_idle();
      while (cpl_model.size() != 0) pop_completion();
    end
    ready_percent = 60;

    // Random command stream against the model, with stalls on both settings ports
    for (int i = 0; i < 600; i++) begin
      read_reg(A_CMD_STATUS, data);
      if (data[16]) begin
        pop_completion();
      end else begin
        push_command(random_command(48), 1'b0);
      end
      if ($urandom_range(99, 0) < 40) pop_completion();
      if (i % 100 == 50) ready_percent = $urandom_range(100, 10);
    end
    ready_percent = 100;
    while (cpl_model.size() != 0) pop_completion();
    wait_commands_idle();
    pop_completion();
    check_cmd_status(0, 0);
    if (steps.size() != 0) fail("settings or barriers missing at the ports");

    // Reset in mid-operation: a create held at the scheduler port and a write in its access phase
    ready_percent = 0;
    for (int i = 0; i < 4; i++) begin
      automatic cmd_t c;
      c.opcode = OP_CREATE;
      c.tag = i;
      c.arg0 = {8'd1, 8'd2, 16'(2000 + i)};
      c.arg1 = {8'd0, 8'd3, 16'd500};
      c.arg2 = '0;
      c.arg3 = '0;
      push_command(c, 1'b0);
    end
    run_events(20, 50);
    if (!qcfg_sched_valid) fail("no setting waiting at the scheduler port");
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = A_IRQ_ENABLE;
    pwdata  = 32'hF;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    if (!pready) fail("no response in the second access cycle");
    rst_n     = 1'b0;
    init_done = 1'b0;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    repeat (3) begin
      if (pready !== 1'b1 || pslverr !== 1'b1 || irq !== 1'b0 || qcfg_sched_valid !== 1'b0
          || qcfg_adm_valid !== 1'b0)
        fail("outputs not idle in reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
    for (int a = 0; a < 16'h2000; a += 4) begin
      r = info(16'(a));
      if (r.kind inside {K_RW, K_WINDOW}) model[16'(a)] = r.reset;
    end
    live.delete();
    node_port.delete();
    node_class.delete();
    cpl_model.delete();
    steps.delete();
    irq_model = '0;
    ready_percent = 60;
    expect_read(A_IRQ_ENABLE, 32'h0);
    sweep();
    check_cfg();
    check_cmd_status(0, 0);
    check_irq(4'b0000);
    expect_read(A_LEN_ERROR_COUNT, 0);
    expect_read(A_HEADROOM_FAULT_COUNT, 0);
    expect_read(A_DROP_COUNT, 0);
    for (int i = 0; i < 2; i++) begin
      automatic cmd_t c;
      c.opcode = OP_CREATE;
      c.tag = 10 + i;
      c.arg0 = {8'd1, 8'd2, 16'(i == 0 ? 2000 : 0)};
      c.arg1 = {8'd0, 8'd3, 16'd500};
      c.arg2 = '0;
      c.arg3 = '0;
      push_command(c, 1'b0);
    end
    pending_writes = sched_writes;
    idle(50);
    if (sched_writes != pending_writes) fail("a command ran before initialization ended");
    init_done = 1'b1;
    wait_commands_idle();
    while (cpl_model.size() != 0) pop_completion();
    check_irq(4'b0001);

    // Transfers that meet reset: one in its access phase when reset comes,
    // writes and reads in reset, and one set up in the last cycle of reset
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = A_CTRL;
    pwdata  = 32'h1;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    if (pready !== 1'b0) fail("no wait state in the first access cycle");
    @(negedge clk);
    if (pready !== 1'b1 || pslverr !== 1'b1) fail("a write in its access phase at reset ended without an error");
    psel    = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    refused_in_reset(1'b1, A_CTRL, 32'h1, 1'b0);
    refused_in_reset(1'b0, A_ID, '0, 1'b0);
    refused_in_reset(1'b1, A_IRQ_ENABLE, 32'hF, 1'b0);
    refused_in_reset(1'b0, A_CTRL, '0, 1'b0);
    refused_in_reset(1'b1, A_CTRL, 32'h1, 1'b1);
    expect_read(A_CTRL, 32'h0);
    expect_read(A_IRQ_ENABLE, 32'h0);

    // An access set up in the first cycle after reset works
    rst_n = 1'b0;
    idle(2);
    rst_n = 1'b1;
    expect_read(A_ID, 32'h4754_4D31);
    write_ok(A_CTRL, 32'h1);
    expect_read(A_CTRL, 32'h1);

    $display("MEASURED accesses %0d, cycles per access %0.2f, errors answered %0d", accesses,
             real'(access_cycles) / accesses, slverrs);
    $display("MEASURED commands %0d, completions %0d, scheduler writes %0d, admission writes %0d",
             commands, completions, sched_writes, adm_writes);
    $display("MEASURED shaper writes %0d, barriers %0d", shaper_writes, barrier_writes);
    if (shaper_writes == 0) fail("no shaper setting was issued");
    if (barrier_writes == 0) fail("no barrier was issued");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
