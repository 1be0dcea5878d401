// Queue stage of the decision pipeline. Each (port, class) node keeps a
// list of active queues, served by deficit round robin in its surplus form
// (gtm_queue_sched_loop). Activations, queues coming back from their bucket
// and migrating queues join the lists through the two lanes of
// gtm_queue_sched_act,
// moved queues are visited and migrated by gtm_queue_sched_visit, and
// gtm_queue_sched_away keeps the queues that wait in flight or in the wheel.
module gtm_queue_sched
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    parameter int ACT_FIFO_DEPTH = 4,
    parameter int TIME_W = 32,
    parameter int SOON_WAIT_W = 4,
    parameter int NEXT_W = 5
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [TIME_W-1:0] i_time,

    // Activations from the queue manager
    input  logic i_act_valid,
    input  act_t i_act,
    output logic o_act_ready,

    // Per-queue settings. The threshold profile is for admission.
    input  logic  i_qcfg_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  qcfg_t i_qcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  o_qcfg_ready,

    // Pick from the class stage, cycle t
    input  logic                               i_pick_valid,
    input  port_t                              i_pick_port,
    input  logic  [NUM_PORTS-1:0][CLASS_W-1:0] i_port_cls,
    output logic  [NUM_NODES-1:0]              o_backlog,

    // Update of that pick, cycle t+1
    output logic o_upd_served,
    output len_t o_upd_len,
    output logic o_upd_empties,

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

    // Dequeued copies
    output logic o_deq_valid,
    output deq_t o_deq,

    // Queue buckets: look-up at the pick, state and operation at the update
    output logic                    o_look_valid,
    output qid_t                    o_look_qid,
    input  logic                    i_shaped,
    input  logic                    i_open,
    input  logic                    i_soon,
    input  logic  [SOON_WAIT_W-1:0] i_open_wait,
    input  logic                    i_later,
    input  logic  [     NEXT_W-1:0] i_later_wait,
    input  logic                    i_next_valid,
    input  logic  [     NEXT_W-1:0] i_next_wait,
    input  logic                    i_next_far,
    input  logic                    i_hot,
    input  logic                    i_busy,
    input  logic                    i_defer,
    input  logic                    i_reply_due,
    output logic                    o_op_valid,
    output logic                    o_op_charge,
    output logic                    o_op_reply,
    output logic                    o_op_late,
    output logic                    o_op_front,
    output len_t                    o_op_len,
    output port_t                   o_op_port,
    output logic  [SHAPER_OP_COUNT_W-1:0] o_op_count,
    input  logic                    i_shaper_hold,

    // Bucket replies for queues in flight, and refreshes after a cut wait
    input  logic              i_open_valid,
    input  qid_t              i_open_qid,
    input  logic              i_open_front,
    input  logic [SHAPER_OP_COUNT_W-1:0] i_open_count,
    input  logic              i_open_later,
    input  logic [TIME_W-1:0] i_open_time,
    input  logic              i_closed_valid,
    input  qid_t              i_closed_qid,
    input  logic [SHAPER_OP_COUNT_W-1:0] i_closed_count,
    input  logic [TIME_W-1:0] i_closed_time,
    input  logic              i_closed_cut,
    output logic              o_refresh_valid,
    output qid_t              o_refresh_qid,
    output logic [SHAPER_OP_COUNT_W-1:0] o_refresh_count,
    input  logic              i_refresh_ready,

    // Setting of a queue bucket, as it completes
    input logic i_set_done,
    input qid_t i_set_qid,

    // Timing wheel
    output logic                   o_insert_valid,
    output qid_t                   o_insert_qid,
    output logic [WHEEL_TAG_W-1:0] o_insert_tag,
    output logic [     TIME_W-1:0] o_insert_time,
    input  logic                   i_insert_ready,
    input  logic                   i_expire_valid,
    input  qid_t                   i_expire_qid,
    input  logic [WHEEL_TAG_W-1:0] i_expire_tag,
    output logic                   o_expire_ready,
    input  qid_t                   i_check_qid,
    input  logic [WHEEL_TAG_W-1:0] i_check_tag,
    output logic                   o_check_stale,

    // Bucket of a queue back from the wheel, open from the next cycle on
    output logic o_opened_valid,
    output qid_t o_opened_qid,

    output logic o_pick_enable,
    output logic o_init_done
);


  localparam int QADDR_W = $clog2(NUM_QUEUES);

  typedef logic [QADDR_W-1:0] qaddr_t;

  // Queue addresses
  qaddr_t                  qcfg_in_addr;
  qaddr_t                  qcfg_addr;
  qaddr_t                  act_addr;
  qaddr_t                  act_read_addr;
  qaddr_t                  ret_read_addr;
  qaddr_t                  ret_addr;
  qaddr_t                  upd_addr;

  // Initialization
  logic                    init_busy_r;
  qaddr_t                  init_idx_r;
  logic                    act_fifo_full;

  // Settings
  logic                    qcfg_waiting;
  logic                    qcfg_apply;
  logic                    qcfg_create;
  logic   [ QUANTUM_W-1:0] qcfg_quantum;
  logic                    setting_we;
  logic   [   QADDR_W-1:0] setting_waddr;
  node_t                   setting_node;
  logic                    read_valid;
  logic   [   QADDR_W-1:0] read_addr;
  logic   [ QUANTUM_W-1:0] quantum;

  // Update stage
  logic                    deficit_busy;
  qid_t                    upd_qid;
  node_t                   upd_node;
  logic                    upd_leave;
  logic                    upd_migrate;
  logic                    upd_away;
  logic                    upd_void_leave;
  logic                    upd_park;
  logic                    upd_parks;
  logic                    upd_serve_park;
  logic                    upd_later;
  logic                    upd_moved;
  logic                    upd_evict;
  logic                    upd_opening;

  // Membership
  logic                    qcfg_listed;
  logic                    act_listed;
  logic                    act_read_valid;
  logic                    act_read_listed;
  logic                    act_read_away;
  logic                    ret_read_valid;
  logic                    ret_read_listed;
  logic                    ret_read_pending;
  logic                    ret_read_live;
  logic                    qcfg_returning;

  // Activation path
  logic                    act_valid;
  node_t                   act_node;
  logic                    act_absorb;
  logic                    ret_valid;
  logic                    ret_pop;
  logic                    append;
  qid_t                    append_qid;
  node_t                   append_node;
  logic                    append_front;
  logic                    append_blocked;
  logic                    front_hold_nxt;
  node_t                   front_node_nxt;
  logic                    move_pop;
  node_t                   move_node;
  logic                    rejoin_empty;
  qid_t                    rejoin_qid;
  logic                    rejoin_front;
  logic                    rejoin_wheel;
  logic                    rejoin_load;
  logic                    replies_backed_up;

  // Moves and visits
  logic                    migrate_valid;
  qid_t                    migrate_qid;
  logic                    migrate_load;
  logic                    visit_offer;
  logic                    visit_force;
  node_t                   visit_node;
  logic                    append_force;
  logic                    append_slot;

  assign qcfg_in_addr = qaddr_t'(i_qcfg.qid);
  assign upd_addr = qaddr_t'(upd_qid);

  // A delete waits while its queue is in either stage of the return lane
  assign qcfg_returning = ret_read_valid && ret_read_addr == qcfg_in_addr
      || ret_valid && ret_addr == qcfg_in_addr;

  // Initialization walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_idx_r  <= '0;
    end else if (init_busy_r) begin
      init_idx_r <= init_idx_r + 1'b1;
      if (init_idx_r == qaddr_t'(NUM_QUEUES - 1)) begin
        init_busy_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_busy_r;
  assign o_act_ready = !act_fifo_full && !init_busy_r;
  assign o_pick_enable = !init_busy_r && !qcfg_waiting && !i_pick_hold && !visit_force
      && !append_force && !i_shaper_hold && !replies_backed_up;

  gtm_queue_sched_setting #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_setting (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_qcfg_valid   (i_qcfg_valid),
      .i_qcfg         (i_qcfg),
      .o_qcfg_ready   (o_qcfg_ready),
      .i_qcfg_listed  (qcfg_listed),
      .i_qcfg_returning(qcfg_returning),
      .i_deficit_busy (deficit_busy),
      .i_init_busy    (init_busy_r),
      .i_init_idx     (init_idx_r),
      .o_qcfg_waiting (qcfg_waiting),
      .o_qcfg_apply   (qcfg_apply),
      .o_qcfg_create  (qcfg_create),
      .o_qcfg_addr    (qcfg_addr),
      .o_qcfg_quantum (qcfg_quantum),
      .o_setting_we   (setting_we),
      .o_setting_waddr(setting_waddr),
      .o_setting_node (setting_node),
      .i_read_valid   (read_valid),
      .i_read_addr    (read_addr),
      .o_quantum      (quantum),
      .i_act_read_addr(ret_read_addr),
      .o_act_read_live(ret_read_live)
  );

  gtm_queue_sched_loop #(
      .NUM_QUEUES (NUM_QUEUES),
      .SOON_WAIT_W(SOON_WAIT_W),
      .NEXT_W     (NEXT_W)
  ) u_loop (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_busy     (init_busy_r),
      .i_init_idx      (init_idx_r),
      .i_qcfg_apply    (qcfg_apply),
      .i_qcfg_create   (qcfg_create),
      .i_qcfg_addr     (qcfg_addr),
      .i_qcfg_quantum  (qcfg_quantum),
      .o_deficit_busy  (deficit_busy),
      .i_pick_valid    (i_pick_valid),
      .i_pick_port     (i_pick_port),
      .i_port_cls      (i_port_cls),
      .o_backlog       (o_backlog),
      .o_read_valid    (read_valid),
      .o_read_addr     (read_addr),
      .i_quantum       (quantum),
      .i_visit_offer   (visit_offer && !append_slot),
      .i_visit_node    (visit_node),
      .o_upd_qid       (upd_qid),
      .o_upd_node      (upd_node),
      .o_upd_served    (o_upd_served),
      .o_upd_len       (o_upd_len),
      .o_upd_empties   (o_upd_empties),
      .o_upd_leave     (upd_leave),
      .o_upd_migrate   (upd_migrate),
      .o_upd_away      (upd_away),
      .o_upd_void_leave(upd_void_leave),
      .o_upd_park      (upd_park),
      .o_upd_parks     (upd_parks),
      .o_upd_serve_park(upd_serve_park),
      .o_upd_later     (upd_later),
      .i_upd_moved     (upd_moved),
      .i_upd_evict     (upd_evict),
      .i_upd_opening   (upd_opening),
      .i_migrate_valid (migrate_valid),
      .i_migrate_load  (migrate_load),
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
      .o_deq_valid     (o_deq_valid),
      .o_deq           (o_deq),
      .o_look_valid    (o_look_valid),
      .o_look_qid      (o_look_qid),
      .i_shaped        (i_shaped),
      .i_open          (i_open),
      .i_soon          (i_soon),
      .i_open_wait     (i_open_wait),
      .i_later         (i_later),
      .i_next_valid    (i_next_valid),
      .i_next_wait     (i_next_wait),
      .i_next_far      (i_next_far),
      .i_hot           (i_hot),
      .i_busy          (i_busy),
      .i_defer         (i_defer),
      .i_reply_due     (i_reply_due),
      .o_op_valid      (o_op_valid),
      .o_op_charge     (o_op_charge),
      .o_op_reply      (o_op_reply),
      .o_op_late       (o_op_late),
      .o_op_front      (o_op_front),
      .o_op_len        (o_op_len),
      .o_op_port       (o_op_port),
      .i_set_done      (i_set_done),
      .i_set_qid       (i_set_qid),
      .i_act_append    (append),
      .i_act_front     (append_front),
      .i_act_node      (append_node),
      .i_act_qid       (append_qid),
      .o_act_blocked   (append_blocked),
      .i_front_hold_nxt(front_hold_nxt),
      .i_front_node_nxt(front_node_nxt)
  );

  gtm_queue_sched_act #(
      .NUM_QUEUES    (NUM_QUEUES),
      .ACT_FIFO_DEPTH(ACT_FIFO_DEPTH)
  ) u_act (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_act_valid     (i_act_valid),
      .i_act           (i_act),
      .i_act_ready     (o_act_ready),
      .o_act_fifo_full (act_fifo_full),
      .i_rejoin_empty  (rejoin_empty),
      .i_rejoin_qid    (rejoin_qid),
      .i_rejoin_front  (rejoin_front),
      .i_rejoin_wheel  (rejoin_wheel),
      .o_rejoin_load   (rejoin_load),
      .i_migrate_valid (migrate_valid),
      .i_migrate_qid   (migrate_qid),
      .o_migrate_load  (migrate_load),
      .i_setting_we     (setting_we),
      .i_setting_waddr  (setting_waddr),
      .i_setting_node   (setting_node),
      .i_qcfg_waiting   (qcfg_waiting),
      .i_qcfg_addr      (qcfg_addr),
      .o_read_valid     (act_read_valid),
      .o_read_addr      (act_read_addr),
      .i_read_listed    (act_read_listed),
      .i_read_away      (act_read_away),
      .o_ret_read_valid (ret_read_valid),
      .o_ret_read_addr  (ret_read_addr),
      .i_ret_read_listed(ret_read_listed),
      .i_ret_read_pending(ret_read_pending),
      .i_ret_read_live  (ret_read_live),
      .o_act_valid      (act_valid),
      .o_act_addr       (act_addr),
      .o_act_node       (act_node),
      .o_act_absorb     (act_absorb),
      .o_ret_valid      (ret_valid),
      .o_ret_addr       (ret_addr),
      .o_ret_pop        (ret_pop),
      .o_append         (append),
      .o_append_qid     (append_qid),
      .o_append_node    (append_node),
      .o_append_front   (append_front),
      .i_append_blocked (append_blocked),
      .i_visit_force    (visit_force),
      .o_append_force   (append_force),
      .o_append_slot    (append_slot),
      .o_front_hold_nxt (front_hold_nxt),
      .o_front_node_nxt (front_node_nxt),
      .o_move_pop       (move_pop),
      .o_move_node      (move_node),
      .o_move_done      (o_move_done)
  );

  gtm_queue_sched_visit #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_visit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_busy    (init_busy_r),
      .i_qcfg_valid   (i_qcfg_valid),
      .i_qcfg         (i_qcfg),
      .i_qcfg_listed  (qcfg_listed),
      .i_move_pop     (move_pop),
      .i_act_addr     (act_addr),
      .i_act_node     (act_node),
      .i_move_node    (move_node),
      .i_act_listed   (act_listed),
      .i_upd_qid      (upd_qid),
      .i_upd_node     (upd_node),
      .i_upd_leave    (upd_leave),
      .i_upd_migrate  (upd_migrate),
      .o_upd_moved    (upd_moved),
      .o_upd_evict    (upd_evict),
      .o_migrate_valid(migrate_valid),
      .o_migrate_qid  (migrate_qid),
      .i_migrate_load (migrate_load),
      .i_pick_valid   (i_pick_valid || append_slot),
      .o_visit_offer  (visit_offer),
      .o_visit_force  (visit_force),
      .o_visit_node   (visit_node)
  );

  gtm_queue_sched_away #(
      .NUM_QUEUES (NUM_QUEUES),
      .TIME_W     (TIME_W),
      .SOON_WAIT_W(SOON_WAIT_W),
      .NEXT_W     (NEXT_W)
  ) u_away (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_time             (i_time),
      .i_append           (append),
      .i_append_addr      (qaddr_t'(append_qid)),
      .i_upd_leave        (upd_leave),
      .i_upd_qid          (upd_qid),
      .i_qcfg_addr        (qcfg_in_addr),
      .o_qcfg_listed      (qcfg_listed),
      .i_act_valid        (act_valid),
      .i_act_addr         (act_addr),
      .o_act_listed       (act_listed),
      .i_act_read_valid   (act_read_valid),
      .i_act_read_addr    (act_read_addr),
      .o_act_read_listed  (act_read_listed),
      .o_act_read_away    (act_read_away),
      .i_ret_read_addr    (ret_read_addr),
      .o_ret_read_listed  (ret_read_listed),
      .o_ret_read_pending (ret_read_pending),
      .i_upd_away         (upd_away),
      .i_upd_void_leave   (upd_void_leave),
      .i_upd_park         (upd_park),
      .i_upd_parks        (upd_parks),
      .i_upd_serve_park   (upd_serve_park),
      .i_upd_later        (upd_later),
      .i_op_valid         (o_op_valid),
      .o_op_count         (o_op_count),
      .i_peek_more        (i_peek_more),
      .i_open_wait        (i_open_wait),
      .i_next_wait        (i_next_wait),
      .i_later_wait       (i_later_wait),
      .o_upd_opening      (upd_opening),
      .i_ret_pop          (ret_pop),
      .i_ret_addr         (ret_addr),
      .i_act_absorb       (act_absorb),
      .i_qcfg_create      (qcfg_apply && qcfg_create),
      .i_qcfg_create_addr (qcfg_addr),
      .i_rejoin_load      (rejoin_load),
      .o_rejoin_empty     (rejoin_empty),
      .o_rejoin_qid       (rejoin_qid),
      .o_rejoin_front     (rejoin_front),
      .o_rejoin_wheel     (rejoin_wheel),
      .o_replies_backed_up(replies_backed_up),
      .i_open_valid       (i_open_valid),
      .i_open_qid         (i_open_qid),
      .i_open_front       (i_open_front),
      .i_open_count       (i_open_count),
      .i_open_later       (i_open_later),
      .i_open_time        (i_open_time),
      .i_closed_valid     (i_closed_valid),
      .i_closed_qid       (i_closed_qid),
      .i_closed_count     (i_closed_count),
      .i_closed_time      (i_closed_time),
      .i_closed_cut       (i_closed_cut),
      .o_refresh_valid    (o_refresh_valid),
      .o_refresh_qid      (o_refresh_qid),
      .o_refresh_count    (o_refresh_count),
      .i_refresh_ready    (i_refresh_ready),
      .i_set_done         (i_set_done),
      .i_set_qid          (i_set_qid),
      .o_insert_valid     (o_insert_valid),
      .o_insert_qid       (o_insert_qid),
      .o_insert_tag       (o_insert_tag),
      .o_insert_time      (o_insert_time),
      .i_insert_ready     (i_insert_ready),
      .i_expire_valid     (i_expire_valid),
      .i_expire_qid       (i_expire_qid),
      .i_expire_tag       (i_expire_tag),
      .o_expire_ready     (o_expire_ready),
      .i_check_qid        (i_check_qid),
      .i_check_tag        (i_check_tag),
      .o_check_stale      (o_check_stale),
      .o_opened_valid     (o_opened_valid),
      .o_opened_qid       (o_opened_qid)
  );

`ifndef SYNTHESIS
  // Node of each queue as settings and moves give it
  node_t node_shadow[NUM_QUEUES];

  always_ff @(posedge i_clk) begin
    if (setting_we) begin
      node_shadow[setting_waddr] <= setting_node;
    end
    if (move_pop) begin
      node_shadow[act_addr] <= move_node;
    end
  end

  a_served_queue_in_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_upd_served |-> node_shadow[upd_addr] == upd_node);

  // Every append goes to the node that its queue has now
  a_append_in_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      append |-> node_shadow[qaddr_t'(append_qid)] == append_node);

  // No return that has read its live bit meets the delete of its queue
  a_delete_not_returning :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      qcfg_apply && !u_setting.qcfg_r.enable |-> !(ret_valid && ret_addr == qcfg_addr));
`endif

endmodule
