// Decision pipeline: the port and class pick, the queue stage, the queue
// buckets and the timing wheel of shaped-out queues.
module gtm_sched
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    parameter int TIME_W = 32
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input cfg_t              i_cfg,
    input logic [TIME_W-1:0] i_time,

    // Queue bucket settings
    input  logic         i_queue_set_valid,
    input  queue_shape_t i_queue_set,
    output logic         o_queue_set_ready,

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
    input  logic  i_peek_present,
    output logic  o_pop_valid,
    output qid_t  o_pop_qid,
    input  logic  i_pop_desc_valid,
    input  desc_t i_pop_desc,

    // Queue frozen by a flush, and decision slots it takes
    input logic i_frozen_valid,
    input qid_t i_frozen_qid,
    input logic i_pick_hold,

    // A move has reached its queue
    output logic o_move_done,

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

  // A queue bucket that opens within this many cycles of its charge keeps its
  // queue listed
  localparam int QUEUE_SOON = 15;
  localparam int SOON_WAIT_W = $clog2(QUEUE_SOON + 1);
  localparam int NEXT_W = $clog2(2 * QUEUE_SOON + 1);

  logic                               pick_valid;
  port_t                              pick_port;
  logic  [NUM_PORTS-1:0][CLASS_W-1:0] port_cls;
  logic  [NUM_NODES-1:0]              backlog;
  logic                               upd_served;
  len_t                               upd_len;
  logic                               upd_empties;
  logic                               init_done;
  logic                               pick_enable;

  // Queue buckets and the wheel
  logic                               look_valid;
  qid_t                               look_qid;
  logic                               shaped;
  logic                               open;
  logic                               soon;
  logic                               hot;
  logic                               busy;
  logic                               reply_due;
  logic                               op_valid;
  logic                               op_charge;
  logic                               op_reply;
  logic                               op_front;
  logic                               open_front;
  logic [SHAPER_OP_COUNT_W-1:0]       open_count;
  logic [SHAPER_OP_COUNT_W-1:0]       closed_count;
  logic [SHAPER_OP_COUNT_W-1:0]       op_count;
  logic [SHAPER_OP_COUNT_W-1:0]       refresh_count;
  logic                               open_later;
  logic [TIME_W-1:0]                  open_time;
  len_t                               op_len;
  port_t                              op_port;
  logic                               shaper_hold;
  logic                               open_valid;
  qid_t                               open_qid;
  logic                               closed_valid;
  qid_t                               closed_qid;
  logic  [TIME_W-1:0]                 closed_time;
  logic                               closed_cut;
  logic                               refresh_valid;
  qid_t                               refresh_qid;
  logic                               refresh_ready;
  logic                               insert_valid;
  qid_t                               insert_qid;
  logic  [TIME_W-1:0]                 insert_time;
  logic                               insert_ready;
  logic                               expire_valid;
  qid_t                               expire_qid;
  logic  [WHEEL_TAG_W-1:0]            insert_tag;
  logic  [WHEEL_TAG_W-1:0]            expire_tag;
  logic                               expire_ready;
  qid_t                               check_qid;
  logic  [WHEEL_TAG_W-1:0]            check_tag;
  logic                               check_stale;
  logic                               opened_valid;
  logic  [SOON_WAIT_W-1:0]            open_wait;
  logic                               later;
  logic  [NEXT_W-1:0]                 later_wait;
  logic                               next_valid;
  logic                               defer;
  logic                               op_late;
  logic  [NEXT_W-1:0]                 next_wait;
  logic                               next_far;
  qid_t                               opened_qid;
  logic                               shaper_init_done;
  logic                               wheel_init_done;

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
      .NUM_QUEUES (NUM_QUEUES),
      .TIME_W     (TIME_W),
      .SOON_WAIT_W(SOON_WAIT_W),
      .NEXT_W     (NEXT_W)
  ) u_queue_sched (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_time          (i_time),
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
      .i_peek_present  (i_peek_present),
      .o_pop_valid     (o_pop_valid),
      .o_pop_qid       (o_pop_qid),
      .i_pop_desc_valid(i_pop_desc_valid),
      .i_pop_desc      (i_pop_desc),
      .i_frozen_valid  (i_frozen_valid),
      .i_frozen_qid    (i_frozen_qid),
      .i_pick_hold     (i_pick_hold),
      .o_move_done     (o_move_done),
      .o_deq_valid     (o_deq_valid),
      .o_deq           (o_deq),
      .o_look_valid    (look_valid),
      .o_look_qid      (look_qid),
      .i_shaped        (shaped),
      .i_open          (open),
      .i_soon          (soon),
      .i_open_wait     (open_wait),
      .i_later         (later),
      .i_later_wait    (later_wait),
      .i_next_valid    (next_valid),
      .i_next_wait     (next_wait),
      .i_next_far      (next_far),
      .i_hot           (hot),
      .i_busy          (busy),
      .i_defer         (defer),
      .i_reply_due     (reply_due),
      .o_op_valid      (op_valid),
      .o_op_charge     (op_charge),
      .o_op_reply      (op_reply),
      .o_op_late       (op_late),
      .o_op_front      (op_front),
      .o_op_len        (op_len),
      .o_op_port       (op_port),
      .o_op_count      (op_count),
      .i_shaper_hold   (shaper_hold),
      .i_open_valid    (open_valid),
      .i_open_qid      (open_qid),
      .i_open_front    (open_front),
      .i_open_count    (open_count),
      .i_open_later    (open_later),
      .i_open_time     (open_time),
      .i_closed_valid  (closed_valid),
      .i_closed_qid    (closed_qid),
      .i_closed_count  (closed_count),
      .i_closed_time   (closed_time),
      .i_closed_cut    (closed_cut),
      .o_refresh_valid (refresh_valid),
      .o_refresh_qid   (refresh_qid),
      .o_refresh_count (refresh_count),
      .i_refresh_ready (refresh_ready),
      .i_set_done      (i_queue_set_valid && o_queue_set_ready),
      .i_set_qid       (i_queue_set.qid),
      .o_insert_valid  (insert_valid),
      .o_insert_qid    (insert_qid),
      .o_insert_tag    (insert_tag),
      .o_insert_time   (insert_time),
      .i_insert_ready  (insert_ready),
      .i_expire_valid  (expire_valid),
      .i_expire_qid    (expire_qid),
      .i_expire_tag    (expire_tag),
      .o_expire_ready  (expire_ready),
      .i_check_qid     (check_qid),
      .i_check_tag     (check_tag),
      .o_check_stale   (check_stale),
      .o_opened_valid  (opened_valid),
      .o_opened_qid    (opened_qid),
      .o_pick_enable   (pick_enable),
      .o_init_done     (init_done)
  );

  gtm_queue_shaper #(
      .NUM_QUEUES(NUM_QUEUES),
      .TIME_W    (TIME_W),
      .SOON      (QUEUE_SOON)
  ) u_queue_shaper (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time         (i_time),
      .i_cfg          (i_cfg),
      .i_set_valid    (i_queue_set_valid),
      .i_set          (i_queue_set),
      .o_set_ready    (o_queue_set_ready),
      .i_look_valid   (look_valid),
      .i_look_qid     (look_qid),
      .o_shaped       (shaped),
      .o_open         (open),
      .o_soon         (soon),
      .o_open_wait    (open_wait),
      .o_later        (later),
      .o_later_wait   (later_wait),
      .o_next_valid   (next_valid),
      .o_next_wait    (next_wait),
      .o_next_far     (next_far),
      .o_hot          (hot),
      .o_busy         (busy),
      .o_defer        (defer),
      .o_reply_due    (reply_due),
      .i_op_valid     (op_valid),
      .i_op_charge    (op_charge),
      .i_op_reply     (op_reply),
      .i_op_late      (op_late),
      .i_op_front     (op_front),
      .i_op_len       (op_len),
      .i_op_port      (op_port),
      .i_op_count     (op_count),
      .i_opened_valid (opened_valid),
      .i_opened_qid   (opened_qid),
      .i_refresh_valid(refresh_valid),
      .i_refresh_qid  (refresh_qid),
      .i_refresh_count(refresh_count),
      .o_refresh_ready(refresh_ready),
      .o_hold         (shaper_hold),
      .o_open_valid   (open_valid),
      .o_open_qid     (open_qid),
      .o_open_front   (open_front),
      .o_open_count   (open_count),
      .o_open_later   (open_later),
      .o_open_time    (open_time),
      .o_closed_valid (closed_valid),
      .o_closed_qid   (closed_qid),
      .o_closed_count (closed_count),
      .o_closed_time  (closed_time),
      .o_closed_cut   (closed_cut),
      .o_init_done    (shaper_init_done)
  );

  gtm_shaper_wheel #(
      .NUM_QUEUES(NUM_QUEUES),
      .TIME_W    (TIME_W)
  ) u_wheel (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_time        (i_time),
      .i_insert_valid(insert_valid),
      .i_insert_qid  (insert_qid),
      .i_insert_tag  (insert_tag),
      .i_insert_time (insert_time),
      .o_insert_ready(insert_ready),
      .o_expire_valid(expire_valid),
      .o_expire_qid  (expire_qid),
      .o_expire_tag  (expire_tag),
      .i_expire_ready(expire_ready),
      .o_check_qid   (check_qid),
      .o_check_tag   (check_tag),
      .i_check_stale (check_stale),
      .o_init_done   (wheel_init_done)
  );

  assign o_init_done = init_done && shaper_init_done && wheel_init_done;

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
