// APB register block. Every transfer takes one wait state: we latch the
// address in the setup phase, decode and read in the first access cycle, and
// commit writes and read side effects at the end of the second. The settings
// drive o_cfg straight from flip-flops. The decode and the registers are in
// gtm_csr_regs, and the command queue sits below.
module gtm_csr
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

    // APB4
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [15:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq,

    output cfg_t      o_cfg,
    input  logic      i_init_done,
    input  events_t   i_events,
    input  cell_cnt_t i_free_cells,

    // Queue settings to admission and the scheduler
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
    input  logic        i_shaper_cfg_ready,

    // Register windows of the units
    output logic     [NUM_WINDOWS-1:0] o_win_valid,
    output win_req_t                   o_win_req,
    input  logic     [NUM_WINDOWS-1:0] i_win_ready,
    input  win_rsp_t [NUM_WINDOWS-1:0] i_win_rsp
);

  localparam int ADDR_W = 16;
  localparam int DATA_W32 = 32;
  localparam int OPCODE_W = 4;
  localparam int STATUS_W = 4;
  localparam int CMD_COUNT_W = 5;
  localparam int CPL_COUNT_W = 5;
  localparam int WIN_WAIT_W = 10;

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_DECODE,
    APB_WINDOW,
    APB_RESPOND
  } apb_e;

  // APB transfer
  apb_e apb_r;
  apb_e apb_nxt;
  logic [ADDR_W-1:0] addr_r;
  logic [ADDR_W-1:0] addr_nxt;
  logic write_r;
  logic write_nxt;
  logic [DATA_W32-1:0] wdata_r;
  logic [DATA_W32-1:0] wdata_nxt;
  logic full_strobe_r;
  logic full_strobe_nxt;
  logic commit_r;
  logic commit_nxt;
  logic cpl_pop_r;
  logic cpl_pop_nxt;
  logic [DATA_W32-1:0] prdata_r;
  logic [DATA_W32-1:0] prdata_nxt;
  win_e win_sel_r;
  win_e win_sel_nxt;
  logic win_valid_r;
  logic win_valid_nxt;
  logic pslverr_r;
  logic pslverr_nxt;
  logic pready_r;
  logic pready_nxt;

  // Decode, in gtm_csr_regs
  logic reg_window;
  logic cpl_read;
  win_e win_sel;
  logic win_answer;
  win_rsp_t win_rsp;
  logic access_error;
  logic [DATA_W32-1:0] read_value;
  logic write_commit;
  cfg_t cfg;

  // Command queue
  logic cmd_push;
  logic [DATA_W32-1:0] cmd_arg0;
  logic [DATA_W32-1:0] cmd_arg1;
  logic [DATA_W32-1:0] cmd_arg2;
  logic [DATA_W32-1:0] cmd_arg3;
  logic [CMD_COUNT_W-1:0] cmd_pending;
  logic cmd_full;
  logic cpl_valid;
  logic [STATUS_W-1:0] cpl_status;
  logic [OPCODE_W-1:0] cpl_opcode;
  logic [CMD_TAG_W-1:0] cpl_tag;
  logic [CPL_COUNT_W-1:0] cpl_count;
  logic cmd_done;
  logic cmd_error;

  // Transfer sequencing
  always_comb begin
    apb_nxt         = apb_r;
    addr_nxt        = addr_r;
    write_nxt       = write_r;
    wdata_nxt       = wdata_r;
    full_strobe_nxt = full_strobe_r;
    commit_nxt      = commit_r;
    cpl_pop_nxt     = cpl_pop_r;
    prdata_nxt      = '0;
    pslverr_nxt     = 1'b0;
    win_sel_nxt     = win_sel_r;
    win_valid_nxt   = 1'b0;

    case (apb_r)
      APB_IDLE: begin
        if (i_psel && !i_penable) begin
          addr_nxt        = i_paddr;
          write_nxt       = i_pwrite;
          wdata_nxt       = i_pwdata;
          full_strobe_nxt = &i_pstrb;
          apb_nxt         = APB_DECODE;
        end
      end

      APB_DECODE: begin
        if (reg_window && !access_error) begin
          win_sel_nxt   = win_sel;
          win_valid_nxt = 1'b1;
          apb_nxt       = APB_WINDOW;
        end else begin
          commit_nxt  = !access_error;
          cpl_pop_nxt = !access_error && !write_r && cpl_read && cpl_valid;
          prdata_nxt  = access_error || write_r ? '0 : read_value;
          pslverr_nxt = access_error;
          apb_nxt     = APB_RESPOND;
        end
      end

      // The unit owns the register and answers in its own time
      APB_WINDOW: begin
        if (win_answer) begin
          prdata_nxt  = win_rsp.error || write_r ? '0 : win_rsp.rdata;
          pslverr_nxt = win_rsp.error;
          apb_nxt     = APB_RESPOND;
        end
      end

      APB_RESPOND: begin
        commit_nxt  = 1'b0;
        cpl_pop_nxt = 1'b0;
        apb_nxt     = APB_IDLE;
      end

      default: apb_nxt = APB_IDLE;
    endcase

    pready_nxt = !(apb_nxt inside {APB_DECODE, APB_WINDOW});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_r         <= APB_IDLE;
      addr_r        <= '0;
      write_r       <= 1'b0;
      wdata_r       <= '0;
      full_strobe_r <= 1'b0;
      commit_r      <= 1'b0;
      cpl_pop_r     <= 1'b0;
      prdata_r      <= '0;
      // A transfer that meets reset ends at once with an error
      pslverr_r     <= 1'b1;
      pready_r      <= 1'b1;
      win_sel_r     <= WIN_PORT_SPEED;
      win_valid_r   <= 1'b0;
    end else begin
      apb_r         <= apb_nxt;
      addr_r        <= addr_nxt;
      write_r       <= write_nxt;
      wdata_r       <= wdata_nxt;
      full_strobe_r <= full_strobe_nxt;
      commit_r      <= commit_nxt;
      cpl_pop_r     <= cpl_pop_nxt;
      prdata_r      <= prdata_nxt;
      pslverr_r     <= pslverr_nxt;
      pready_r      <= pready_nxt;
      win_sel_r     <= win_sel_nxt;
      win_valid_r   <= win_valid_nxt;
    end
  end

  // Window requests
  always_comb begin
    o_win_valid = '0;
    win_answer  = 1'b0;
    win_rsp     = '0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if (win_sel_r == win_e'(w)) begin
        o_win_valid[w] = win_valid_r;
        win_answer     = apb_r == APB_WINDOW && i_win_ready[w];
        win_rsp        = i_win_rsp[w];
      end
    end
  end

  assign o_win_req = '{write: write_r, addr: addr_r, wdata: wdata_r};

  assign o_prdata  = prdata_r;
  assign o_pslverr = pslverr_r;
  assign o_pready  = pready_r;

  // Decode and registers
  assign write_commit = apb_r == APB_RESPOND && commit_r && write_r;

  gtm_csr_regs #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_CELLS (NUM_CELLS),
      .PFC_EN    (PFC_EN),
      .WRED_EN   (WRED_EN),
      .MCAST_EN  (MCAST_EN)
  ) u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_addr        (addr_r),
      .i_write       (write_r),
      .i_wdata       (wdata_r),
      .i_full_strobe (full_strobe_r),
      .i_write_commit(write_commit),
      .o_access_error(access_error),
      .o_window      (reg_window),
      .o_win_sel     (win_sel),
      .o_cpl_read    (cpl_read),
      .o_read_value  (read_value),
      .o_cmd_push    (cmd_push),
      .o_cmd_arg0    (cmd_arg0),
      .o_cmd_arg1    (cmd_arg1),
      .o_cmd_arg2    (cmd_arg2),
      .o_cmd_arg3    (cmd_arg3),
      .i_cmd_pending (cmd_pending),
      .i_cmd_full    (cmd_full),
      .i_cpl_valid   (cpl_valid),
      .i_cpl_status  (cpl_status),
      .i_cpl_opcode  (cpl_opcode),
      .i_cpl_tag     (cpl_tag),
      .i_cpl_count   (cpl_count),
      .i_cmd_done    (cmd_done),
      .i_cmd_error   (cmd_error),
      .o_cfg         (cfg),
      .o_irq         (o_irq),
      .i_init_done   (i_init_done),
      .i_events      (i_events),
      .i_free_cells  (i_free_cells)
  );

  assign o_cfg = cfg;

  // Port enables for the move check
  logic [NUM_PORTS-1:0] port_enable;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_enable[port] = cfg.port[port].enable;
    end
  end

  // Command queue
  gtm_cmd #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_cmd (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_push            (cmd_push),
      .i_push_opcode     (wdata_r[OPCODE_W-1:0]),
      .i_push_tag        (wdata_r[8+:CMD_TAG_W]),
      .i_push_arg0       (cmd_arg0),
      .i_push_arg1       (cmd_arg1),
      .i_push_arg2       (cmd_arg2),
      .i_push_arg3       (cmd_arg3),
      .o_pending         (cmd_pending),
      .o_full            (cmd_full),
      .i_cpl_pop         (cpl_pop_r && apb_r == APB_RESPOND),
      .o_cpl_valid       (cpl_valid),
      .o_cpl_status      (cpl_status),
      .o_cpl_opcode      (cpl_opcode),
      .o_cpl_tag         (cpl_tag),
      .o_cpl_count       (cpl_count),
      .o_done            (cmd_done),
      .o_error           (cmd_error),
      .i_init_done       (i_init_done),
      .i_port_enable     (port_enable),
      .o_qcfg_adm_valid  (o_qcfg_adm_valid),
      .o_qcfg_adm        (o_qcfg_adm),
      .i_qcfg_adm_ready  (i_qcfg_adm_ready),
      .o_qcfg_sched_valid(o_qcfg_sched_valid),
      .o_qcfg_sched      (o_qcfg_sched),
      .i_qcfg_sched_ready(i_qcfg_sched_ready),
      .o_barrier_valid   (o_barrier_valid),
      .o_barrier         (o_barrier),
      .i_barrier_ready   (i_barrier_ready),
      .i_barrier_done    (i_barrier_done),
      .o_shaper_cfg_valid(o_shaper_cfg_valid),
      .o_shaper_cfg      (o_shaper_cfg),
      .i_shaper_cfg_ready(i_shaper_cfg_ready)
  );

  // Protection attributes carry no meaning here
  logic unused_pprot;

  assign unused_pprot = ^i_pprot;

`ifndef SYNTHESIS
  // The first cycle after reset still gives the reset response
  logic reset_seen_r;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= !i_rst_n;
  end

  a_decode_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_r == APB_DECODE |-> i_psel && i_penable && i_paddr == addr_r && i_pwrite == write_r);

  a_respond_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_r == APB_RESPOND |-> i_psel && i_penable && i_paddr == addr_r);

  a_setup_before_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !reset_seen_r && apb_r == APB_IDLE && i_psel |-> !i_penable);

  a_one_wait_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_r == APB_DECODE && apb_nxt == APB_RESPOND |-> !o_pready ##1 o_pready);

  a_window_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_r == APB_WINDOW |-> i_psel && i_penable && i_paddr == addr_r && !o_pready);

  a_window_request_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      win_valid_r |-> apb_r == APB_WINDOW && $onehot(o_win_valid));

  // A unit answers its window within a bounded wait
  logic [WIN_WAIT_W-1:0] win_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || apb_r != APB_WINDOW) begin
      win_wait_r <= '0;
    end else begin
      win_wait_r <= win_wait_r + 1'b1;
    end
  end

  a_window_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_wait_r != '1);

  a_error_only_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);

  a_error_reads_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_prdata == '0);

  a_response_only_in_respond :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !reset_seen_r && apb_r != APB_RESPOND |-> !o_pslverr && o_prdata == '0);

  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_push |-> !cmd_full);

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_pready, o_pslverr, o_irq, o_qcfg_adm_valid, o_qcfg_sched_valid}
  ));
`endif

endmodule
