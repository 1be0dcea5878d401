// Per-queue counts of admission in RAM: the cells admitted to each queue, the
// cells released from it (one copy for the release path and one for the
// request path), and each queue's enable and threshold profile, with the
// forwarding that gives a request in R1 the values written since its read in
// R0. gtm_admission writes the admitted count from its decision record.
module gtm_admission_queues
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096
) (
    input logic i_clk,
    input logic i_rst_n,

    // Initialization walk, which clears every entry
    input logic                          i_init_busy,
    input logic [$clog2(NUM_QUEUES)-1:0] i_init_addr,

    // Request read in R0, and the request in R1
    input logic i_req_fire,
    input qid_t i_req_qid,
    input qid_t i_r1_qid,

    // Release read as it arrives, and applied in the next cycle
    input logic      i_rel_in_valid,
    input qid_t      i_rel_in_qid,
    input logic      i_rel_queue,
    input qid_t      i_rel_qid,
    input cell_cnt_t i_rel_cells,

    // Queue settings
    input logic  i_qcfg_fire,
    input qcfg_t i_qcfg,

    // Decision records: w is being applied now, x the one before it
    input logic      i_w_valid,
    input logic      i_w_adds,
    input qid_t      i_w_qid,
    input cell_cnt_t i_w_adm_new,
    input logic      i_x_valid,
    input qid_t      i_x_qid,
    input cell_cnt_t i_x_adm_new,

    // R1: the queue's settings and counts
    output logic                 o_r1_enabled,
    output logic [PROFILE_W-1:0] o_r1_profile,
    output cell_cnt_t            o_r1_adm,
    output cell_cnt_t            o_r1_rel_base
);

  localparam int QADDR_W = $clog2(NUM_QUEUES);
  localparam int CNT_W = CELL_CNT_W;

  typedef logic [CNT_W-1:0] count_t;
  typedef logic [QADDR_W-1:0] qaddr_t;

  typedef struct packed {
    logic                 live;
    logic [PROFILE_W-1:0] profile;
  } qstate_t;

  function automatic logic queue_in_range(qid_t qid);
    return int'(qid) < NUM_QUEUES;
  endfunction

  function automatic qaddr_t queue_addr(qid_t qid);
    return queue_in_range(qid) ? qaddr_t'(qid) : '0;
  endfunction

  // Inputs under the names that gtm_admission gives them
  logic   init_busy_r;
  qaddr_t init_addr_r;
  logic   req_fire;
  logic   rel_in_valid;
  logic   rel_queue;
  count_t rel_cells;
  logic   qcfg_fire;
  logic   w_valid_r;
  logic   w_adds;
  qid_t   w_qid_r;
  count_t w_adm_new_r;
  logic   x_valid_r;
  qid_t   x_qid_r;
  count_t x_adm_new_r;

  assign init_busy_r  = i_init_busy;
  assign init_addr_r  = i_init_addr;
  assign req_fire     = i_req_fire;
  assign rel_in_valid = i_rel_in_valid;
  assign rel_queue    = i_rel_queue;
  assign rel_cells    = i_rel_cells;
  assign qcfg_fire    = i_qcfg_fire;
  assign w_valid_r    = i_w_valid;
  assign w_adds       = i_w_adds;
  assign w_qid_r      = i_w_qid;
  assign w_adm_new_r  = i_w_adm_new;
  assign x_valid_r    = i_x_valid;
  assign x_qid_r      = i_x_qid;
  assign x_adm_new_r  = i_x_adm_new;

  // Released-cell counter per queue, one copy for each reader
  count_t rel_own_rdata;
  count_t rel_dec_rdata;
  count_t rel_old;
  count_t rel_new;
  logic   rel_ram_we;
  qaddr_t rel_ram_waddr;
  count_t rel_ram_wdata;
  logic   rel_prev_valid_r;
  qid_t   rel_prev_qid_r;
  count_t rel_prev_count_r;

  assign rel_old = rel_prev_valid_r && rel_prev_qid_r == i_rel_qid ? rel_prev_count_r : rel_own_rdata;
  assign rel_new = rel_old + rel_cells;

  assign rel_ram_we = init_busy_r || rel_queue;
  assign rel_ram_waddr = init_busy_r ? init_addr_r : queue_addr(i_rel_qid);
  assign rel_ram_wdata = init_busy_r ? '0 : rel_new;

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(CNT_W)
  ) u_rel_own_ram (
      .i_clk  (i_clk),
      .i_re   (rel_in_valid),
      .i_raddr(queue_addr(i_rel_in_qid)),
      .o_rdata(rel_own_rdata),
      .i_we   (rel_ram_we),
      .i_waddr(rel_ram_waddr),
      .i_wdata(rel_ram_wdata)
  );

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(CNT_W)
  ) u_rel_dec_ram (
      .i_clk  (i_clk),
      .i_re   (req_fire),
      .i_raddr(queue_addr(i_req_qid)),
      .o_rdata(rel_dec_rdata),
      .i_we   (rel_ram_we),
      .i_waddr(rel_ram_waddr),
      .i_wdata(rel_ram_wdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_prev_valid_r <= 1'b0;
    end else begin
      rel_prev_valid_r <= rel_queue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rel_queue) begin
      rel_prev_qid_r   <= i_rel_qid;
      rel_prev_count_r <= rel_new;
    end
  end

  // Queue state, written only from the queue settings port
  qstate_t qstate_rdata;
  qstate_t qcfg_state;
  logic    qcfg_wr_valid_r;
  qid_t    qcfg_wr_qid_r;
  qstate_t qcfg_wr_state_r;

  assign qcfg_state = '{live: i_qcfg.enable, profile: i_qcfg.profile};

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(qstate_t))
  ) u_qstate_ram (
      .i_clk  (i_clk),
      .i_re   (req_fire),
      .i_raddr(queue_addr(i_req_qid)),
      .o_rdata(qstate_rdata),
      .i_we   (init_busy_r || qcfg_fire),
      .i_waddr(init_busy_r ? init_addr_r : queue_addr(i_qcfg.qid)),
      .i_wdata(init_busy_r ? '0 : qcfg_state)
  );

  // A setting written in the cycle of the read reaches the request here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qcfg_wr_valid_r <= 1'b0;
    end else begin
      qcfg_wr_valid_r <= qcfg_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (qcfg_fire) begin
      qcfg_wr_qid_r   <= i_qcfg.qid;
      qcfg_wr_state_r <= qcfg_state;
    end
  end

  // Admitted-cell counter per queue
  count_t adm_rdata;

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(CNT_W)
  ) u_adm_ram (
      .i_clk  (i_clk),
      .i_re   (req_fire),
      .i_raddr(queue_addr(i_req_qid)),
      .o_rdata(adm_rdata),
      .i_we   (init_busy_r || w_adds),
      .i_waddr(init_busy_r ? init_addr_r : queue_addr(w_qid_r)),
      .i_wdata(init_busy_r ? '0 : w_adm_new_r)
  );

  // R1: queue state and forwarding
  qstate_t r1_qstate;
  count_t  r1_adm;
  count_t  r1_rel_base;

  assign r1_qstate = qcfg_wr_valid_r && qcfg_wr_qid_r == i_r1_qid ? qcfg_wr_state_r : qstate_rdata;

  always_comb begin
    r1_adm = adm_rdata;
    if (w_valid_r && w_qid_r == i_r1_qid) begin
      r1_adm = w_adm_new_r;
    end else if (x_valid_r && x_qid_r == i_r1_qid) begin
      r1_adm = x_adm_new_r;
    end
  end

  assign r1_rel_base = rel_prev_valid_r && rel_prev_qid_r == i_r1_qid ? rel_prev_count_r : rel_dec_rdata;

  assign o_r1_enabled  = r1_qstate.live;
  assign o_r1_profile  = r1_qstate.profile;
  assign o_r1_adm      = r1_adm;
  assign o_r1_rel_base = r1_rel_base;

  // Settings that these counts do not read
  logic unused_qcfg;

  assign unused_qcfg = ^{i_qcfg.port, i_qcfg.cls, i_qcfg.quantum};

endmodule
