// Decision pipeline: the port and class pick and the queue stage.
module gtm_sched
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Activations and moves from the queue manager
    input  logic i_act_valid,
    input  act_t i_act,
    output logic o_act_ready,

    // Per-queue port, class and quantum from commands
    input  logic  i_qcfg_valid,
    input  qcfg_t i_qcfg,
    output logic  o_qcfg_ready,

    // Queue manager peek and pop
    output logic  o_peek_valid,
    output qid_t  o_peek_qid,
    input  len_t  i_peek_len,
    input  logic  i_peek_more,
    output logic  o_pop_valid,
    output qid_t  o_pop_qid,
    input  logic  i_pop_desc_valid,
    input  desc_t i_pop_desc,

    // Eligibility from flow control and the shapers
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] i_pause,
    input logic [NUM_NODES-1:0]                  i_cir_ok,
    input logic [NUM_NODES-1:0]                  i_eir_ok,
    input logic [NUM_PORTS-1:0]                  i_port_ok,

    // Dequeued copies to the egress, pending entries freed by the egress
    output logic  o_deq_valid,
    output deq_t  o_deq,
    input  logic  i_pend_free_valid,
    input  node_t i_pend_free_node,

    // Shaper charges
    output logic  o_charge_valid,
    output node_t o_charge_node,
    output len_t  o_charge_len,
    output logic  o_charge_committed,

    output logic o_init_done
);

  logic                               pick_valid;
  port_t                              pick_port;
  logic  [NUM_PORTS-1:0][CLASS_W-1:0] port_cls;
  logic  [NUM_NODES-1:0]              backlog;
  logic                               upd_served;
  len_t                               upd_len;
  logic                               upd_empties;
  logic                               init_done;
  logic                               pick_enable;

  gtm_class_port_sched u_class_port_sched (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_enable         (pick_enable),
      .i_backlog        (backlog),
      .i_pause          (i_pause),
      .i_cir_ok         (i_cir_ok),
      .i_eir_ok         (i_eir_ok),
      .i_port_ok        (i_port_ok),
      .o_pick_valid     (pick_valid),
      .o_pick_port      (pick_port),
      .o_port_cls       (port_cls),
      .i_upd_served     (upd_served),
      .i_upd_len        (upd_len),
      .i_upd_empties    (upd_empties),
      .i_pend_free_valid(i_pend_free_valid),
      .i_pend_free_node (i_pend_free_node),
      .o_charge_valid    (o_charge_valid),
      .o_charge_node     (o_charge_node),
      .o_charge_len      (o_charge_len),
      .o_charge_committed(o_charge_committed)
  );

  gtm_queue_sched #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_queue_sched (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_act_valid     (i_act_valid),
      .i_act           (i_act),
      .o_act_ready     (o_act_ready),
      .i_qcfg_valid    (i_qcfg_valid),
      .i_qcfg          (i_qcfg),
      .o_qcfg_ready    (o_qcfg_ready),
      .i_pick_valid    (pick_valid),
      .i_pick_port     (pick_port),
      .i_port_cls      (port_cls),
      .o_backlog       (backlog),
      .o_upd_served    (upd_served),
      .o_upd_len       (upd_len),
      .o_upd_empties   (upd_empties),
      .o_peek_valid    (o_peek_valid),
      .o_peek_qid      (o_peek_qid),
      .i_peek_len      (i_peek_len),
      .i_peek_more     (i_peek_more),
      .o_pop_valid     (o_pop_valid),
      .o_pop_qid       (o_pop_qid),
      .i_pop_desc_valid(i_pop_desc_valid),
      .i_pop_desc      (i_pop_desc),
      .o_deq_valid     (o_deq_valid),
      .o_deq           (o_deq),
      .o_pick_enable   (pick_enable),
      .o_init_done     (init_done)
  );

  assign o_init_done = init_done;

`ifndef SYNTHESIS
  a_deq_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_peek_valid, o_pop_valid, o_deq_valid}
  ));

  a_pend_free_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pend_free_valid |-> !$isunknown(
      i_pend_free_node
  ));
`endif

endmodule
