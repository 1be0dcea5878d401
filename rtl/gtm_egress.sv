// Egress of the traffic manager. Dequeued packets wait in pending entries per
// (port, class) until the start gate of their port commits them, oldest first
// among the unpaused classes. The fetch engine then follows each committed
// packet's cell chain into the port's beat FIFO, and the beat arbiter sends one
// beat per cycle under the one-cycle ready rule, freeing cells as they leave.
module gtm_egress
  import gtm_pkg::*;
  import gtm_egress_pkg::*;
#(
    parameter bit WRED_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dequeued copies, pending entries freed at the first beat
    input  logic  i_deq_valid,
    input  deq_t  i_deq,
    output logic  o_pend_free_valid,
    output node_t o_pend_free_node,

    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] i_pause,
    input logic i_hold,

    // Cell buffer reads
    output logic  o_rd_bank_nxt_valid,
    output bank_t o_rd_bank_nxt,
    output logic  o_rd_valid,
    output cell_t o_rd_cell,
    input  logic  i_rd_stall_nxt,
    input  data_t i_rd_data,
    input  cell_t i_rd_next,

    // Cells freed as beats leave, and releases to admission
    output logic  o_free_valid,
    output cell_t o_free_cell,
    output logic  o_rel_valid,
    output rel_t  o_rel,
    output logic       o_done_valid,
    output copy_done_t o_done,

    // Egress stream
    output logic                  o_m_tvalid,
    output port_t                 o_m_tdest,
    output data_t                 o_m_tdata,
    output keep_t                 o_m_tkeep,
    output logic                  o_m_tlast,
    input  logic  [NUM_PORTS-1:0] i_m_tready,

    output logic o_init_done
);

  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pause_r;
  logic init_done_r;

  // Gate to fetch
  logic [NUM_PORTS-1:0] staged_valid;
  egr_pkt_t [NUM_PORTS-1:0] staged;
  logic [NUM_PORTS-1:0] take;

  // Fetch to beats
  logic reserve_valid;
  port_t reserve_port;
  logic [NUM_PORTS-1:0] room;
  logic wr_valid;
  port_t wr_port;
  beat_tag_t wr_tag;
  beat_info_t wr_info;
  ecn_mark_t wr_mark;
  data_t wr_data;

  // Beats to gate and fetch
  logic [NUM_PORTS-1:0] cancel;
  class_t [NUM_PORTS-1:0] cancel_cls;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] epoch;
  logic started_valid;
  node_t started_node;

  // Pause, one register from the flow control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pause_r <= '0;
      init_done_r <= 1'b0;
    end else begin
      pause_r <= i_pause;
      init_done_r <= 1'b1;
    end
  end

  gtm_egress_gate u_gate (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_deq_valid    (i_deq_valid),
      .i_deq          (i_deq),
      .i_pause        (pause_r),
      .i_started_valid(started_valid),
      .i_started_node (started_node),
      .i_cancel       (cancel),
      .i_cancel_cls   (cancel_cls),
      .o_staged_valid (staged_valid),
      .o_staged       (staged),
      .i_take         (take)
  );

  gtm_egress_fetch u_fetch (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_staged_valid     (staged_valid),
      .i_staged           (staged),
      .o_take             (take),
      .i_cancel           (cancel),
      .i_cancel_cls       (cancel_cls),
      .i_epoch            (epoch),
      .i_room             (room),
      .o_reserve_valid    (reserve_valid),
      .o_reserve_port     (reserve_port),
      .o_rd_bank_nxt_valid(o_rd_bank_nxt_valid),
      .o_rd_bank_nxt      (o_rd_bank_nxt),
      .o_rd_valid         (o_rd_valid),
      .o_rd_cell          (o_rd_cell),
      .i_rd_stall_nxt     (i_rd_stall_nxt),
      .i_rd_next          (i_rd_next),
      .o_wr_valid         (wr_valid),
      .o_wr_port          (wr_port),
      .o_wr_tag           (wr_tag),
      .o_wr_info          (wr_info),
      .o_wr_mark          (wr_mark)
  );

  // ECN mark
  if (WRED_EN) begin : g_mark
    gtm_egress_mark u_mark (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_wr_valid(wr_valid),
        .i_wr_port (wr_port),
        .i_wr_first(wr_tag.first),
        .i_wr_mark (wr_mark),
        .i_wr_data (i_rd_data),
        .o_wr_data (wr_data)
    );
  end else begin : g_no_mark
    logic unused_mark;

    assign wr_data = i_rd_data;
    assign unused_mark = ^wr_mark;
  end

  gtm_egress_beats u_beats (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_pause        (pause_r),
      .i_hold         (i_hold),
      .i_reserve_valid(reserve_valid),
      .i_reserve_port (reserve_port),
      .o_room         (room),
      .i_wr_valid     (wr_valid),
      .i_wr_port      (wr_port),
      .i_wr_tag       (wr_tag),
      .i_wr_info      (wr_info),
      .i_wr_data      (wr_data),
      .o_cancel       (cancel),
      .o_cancel_cls   (cancel_cls),
      .o_epoch        (epoch),
      .o_started_valid(started_valid),
      .o_started_node (started_node),
      .o_m_tvalid     (o_m_tvalid),
      .o_m_tdest      (o_m_tdest),
      .o_m_tdata      (o_m_tdata),
      .o_m_tkeep      (o_m_tkeep),
      .o_m_tlast      (o_m_tlast),
      .i_m_tready     (i_m_tready),
      .o_free_valid   (o_free_valid),
      .o_free_cell    (o_free_cell),
      .o_rel_valid    (o_rel_valid),
      .o_rel          (o_rel),
      .o_done_valid   (o_done_valid),
      .o_done         (o_done)
  );

  assign o_pend_free_valid = started_valid;
  assign o_pend_free_node = started_node;
  assign o_init_done = init_done_r;

`ifndef SYNTHESIS
  a_rel_at_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rel_valid |-> o_m_tvalid && o_m_tlast);

  a_pend_free_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pend_free_valid |-> o_m_tvalid && o_m_tdest == o_pend_free_node[NODE_W-1:CLASS_W]);
`endif

endmodule
