// Queue settings of the queue stage. A setting request is registered, its
// queue's live bit is looked up in the next cycle, and it is applied and
// acknowledged in the first cycle after that in which the deficit write port
// is free, since a create writes the first quantum through it.
module gtm_queue_sched_setting
  import gtm_pkg::*;
#(
    parameter  int NUM_QUEUES = 4096,
    localparam int QADDR_W    = $clog2(NUM_QUEUES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests from the commands
    input  logic  i_qcfg_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  qcfg_t i_qcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  o_qcfg_ready,
    input  logic  i_qcfg_listed,
    input  logic  i_qcfg_returning,
    input  logic  i_deficit_busy,

    // Initialization walk
    input logic               i_init_busy,
    input logic [QADDR_W-1:0] i_init_idx,

    // Request being applied
    output logic                 o_qcfg_waiting,
    output logic                 o_qcfg_apply,
    output logic                 o_qcfg_create,
    output logic [  QADDR_W-1:0] o_qcfg_addr,
    output logic [QUANTUM_W-1:0] o_qcfg_quantum,

    // Node written with the settings
    output logic                o_setting_we,
    output logic  [QADDR_W-1:0] o_setting_waddr,
    output node_t               o_setting_node,

    // Quantum of the queue read by a pick or visit
    input  logic                 i_read_valid,
    input  logic [  QADDR_W-1:0] i_read_addr,
    output logic [QUANTUM_W-1:0] o_quantum,

    // Live bit of the queue entering the return lane's last stage
    input  logic [QADDR_W-1:0] i_act_read_addr,
    output logic               o_act_read_live
);

  typedef logic [QADDR_W-1:0] qaddr_t;

  typedef struct packed {
    port_t                port;
    class_t               cls;
    logic [QUANTUM_W-1:0] quantum;
  } setting_entry_t;

  typedef struct packed {
    qid_t qid;
    logic enable;
    setting_entry_t setting;
  } setting_request_t;

  logic                              qcfg_take;
  logic                              qcfg_valid_r;
  setting_request_t                  qcfg_r;
  qaddr_t                            qcfg_addr;
  logic             [NUM_QUEUES-1:0] live_r;
  logic                              qcfg_apply;
  logic                              qcfg_looked_r;
  logic                              qcfg_create_r;
  logic                              setting_we;
  qaddr_t                            setting_waddr;
  setting_entry_t                    setting_wdata;
  setting_entry_t                    setting_rdata;

  // The request completes when it is applied, so that an activation of a
  // queue just created always finds its node written.
  assign o_qcfg_ready = qcfg_apply;
  // A delete waits until its queue has left its class list, and while the
  // queue is in the return lane, whose last stage has read its live bit.
  assign qcfg_take = i_qcfg_valid && !i_init_busy && !qcfg_valid_r
      && (i_qcfg.enable || !i_qcfg_listed && !i_qcfg_returning);
  assign qcfg_addr = qaddr_t'(qcfg_r.qid);
  assign qcfg_apply = qcfg_looked_r && !i_deficit_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qcfg_valid_r  <= 1'b0;
      qcfg_looked_r <= 1'b0;
      qcfg_create_r <= 1'b0;
    end else if (qcfg_take) begin
      qcfg_valid_r <= 1'b1;
    end else if (qcfg_apply) begin
      qcfg_valid_r  <= 1'b0;
      qcfg_looked_r <= 1'b0;
    end else if (qcfg_valid_r) begin
      qcfg_looked_r <= 1'b1;
      qcfg_create_r <= qcfg_r.enable && !live_r[qcfg_addr];
    end
  end

  always_ff @(posedge i_clk) begin
    if (qcfg_take) begin
      qcfg_r <= '{
          qid: i_qcfg.qid,
          enable: i_qcfg.enable,
          setting: '{port: i_qcfg.port, cls: i_qcfg.cls, quantum: i_qcfg.quantum}
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else if (qcfg_apply) begin
      live_r[qcfg_addr] <= qcfg_r.enable;
    end
  end

  assign o_qcfg_waiting = qcfg_valid_r;
  assign o_qcfg_apply = qcfg_apply;
  assign o_qcfg_create = qcfg_create_r;
  assign o_qcfg_addr = qcfg_addr;
  assign o_qcfg_quantum = qcfg_r.setting.quantum;
  assign o_act_read_live = live_r[i_act_read_addr];

  assign setting_we = i_init_busy || qcfg_apply;
  assign setting_waddr = i_init_busy ? i_init_idx : qcfg_addr;
  assign setting_wdata = i_init_busy ? '0 : qcfg_r.setting;

  assign o_setting_we = setting_we;
  assign o_setting_waddr = setting_waddr;
  assign o_setting_node = node_of(setting_wdata.port, setting_wdata.cls);

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(setting_entry_t))
  ) u_setting_ram (
      .i_clk  (i_clk),
      .i_re   (i_read_valid),
      .i_raddr(i_read_addr),
      .o_rdata(setting_rdata),
      .i_we   (setting_we),
      .i_waddr(setting_waddr),
      .i_wdata(setting_wdata)
  );

  assign o_quantum = setting_rdata.quantum;

  // The node is read from its own RAM, so the settings copy of it is not read
  logic unused_setting_node;

  assign unused_setting_node = ^{setting_rdata.port, setting_rdata.cls};

`ifndef SYNTHESIS
  a_qcfg_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qcfg_valid && !o_qcfg_ready |=> i_qcfg_valid && $stable(
      i_qcfg
  ));

  a_qcfg_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qcfg_valid |-> int'(i_qcfg.qid) < NUM_QUEUES);
`endif

endmodule
