// Queue stage of the decision pipeline. Each (port, class) node keeps an
// active list of queues, head and tail in flip-flops and links in a RAM, and
// the head queue is served by deficit round robin in its surplus form. The
// head picked in cycle t reads its deficit, quantum and link, and the update in
// t+1 serves it, keeps it at the head, rotates it to the tail or drops it from
// the list. Activations from the queue manager are appended at the tail. A
// moved queue is migrated lazily: when it reaches the head of its old list it
// leaves that list and is activated again on its new node, and a class that
// holds moved queues gets a visit of our own every 16 cycles, so it migrates
// even when the class stage cannot pick it. A shaped queue is served only
// while its bucket is open. A queue whose bucket opens soon stays at the
// head and its class is held until the open cycle; it leaves its list while
// a cold refill is computed, when it empties and when its bucket stays closed
// longer, and waits in flight or in the wheel until its bucket reply or
// expiry brings it back, to the front when it left with deficit.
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
    output logic  o_look_valid,
    output qid_t  o_look_qid,
    input  logic  i_shaped,
    input  logic  i_open,
    input  logic  i_soon,
    input  logic  [SOON_WAIT_W-1:0] i_open_wait,
    input  logic                    i_next_valid,
    input  logic  [NEXT_W-1:0]      i_next_wait,
    input  logic  i_hot,
    input  logic  i_busy,
    input  logic  i_defer,
    input  logic  i_reply_due,
    output logic  o_op_valid,
    output logic  o_op_charge,
    output logic  o_op_reply,
    output logic  o_op_late,
    output logic  o_op_front,
    output len_t  o_op_len,
    output port_t o_op_port,
    input  logic  i_shaper_hold,

    // Bucket replies for queues in flight, and refreshes after a cut wait
    input  logic              i_open_valid,
    input  qid_t              i_open_qid,
    input  logic              i_open_front,
    input  logic              i_closed_valid,
    input  qid_t              i_closed_qid,
    input  logic [TIME_W-1:0] i_closed_time,
    input  logic              i_closed_cut,
    output logic              o_refresh_valid,
    output qid_t              o_refresh_qid,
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

    // Bucket of a queue back from the wheel, open from the next cycle on
    output logic o_opened_valid,
    output qid_t o_opened_qid,

    output logic o_pick_enable,
    output logic o_init_done
);

  localparam int QADDR_W = $clog2(NUM_QUEUES);
  localparam int COUNT_W = $clog2(NUM_QUEUES + 1);
  localparam int VISIT_PERIOD = 16;
  localparam int VISIT_GAP_W = $clog2(VISIT_PERIOD);
  // Queues coming back and queues going to the wheel wait here. Picks stop
  // while either holds more than its limit, which leaves room for every
  // bucket reply still in the pipeline.
  localparam int REJOIN_DEPTH = 32;
  localparam int REJOIN_LIMIT = 16;
  localparam int INSERT_DEPTH = 16;
  localparam int INSERT_LIMIT = 1;
  // A queue is filed in the wheel this many cycles ahead of its open cycle:
  // the wheel returns an entry at least 3 cycles after its time, and the
  // first update that can serve a returned queue comes 6 cycles after its
  // expiry. Its bucket is marked open two cycles before that update.
  localparam int WHEEL_RETURN = 3;
  localparam int REJOIN_LEAD = WHEEL_RETURN + 6;
  localparam int OPEN_MARK_DELAY = REJOIN_LEAD - WHEEL_RETURN - 2;
  localparam int PARK_DEPTH = 4;
  // The foreseen open cycle assumes a next charge no larger than that of a
  // packet of this length
  localparam int FORESEE_LEN = 64;
  localparam int PARK_LIMIT = 1;

  typedef logic [QADDR_W-1:0] qaddr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  // Queue settings entry, written by commands only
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

  typedef struct packed {
    logic   valid;
    qaddr_t addr;
    qid_t   data;
  } link_write_t;

  typedef struct packed {
    logic valid;
    qaddr_t addr;
    deficit_t data;
  } deficit_write_t;

  // Change of a moved flag, applied one cycle after it is decided
  typedef struct packed {
    logic   valid;
    qaddr_t addr;
    node_t  node;
  } moved_event_t;

  // Activation or return taken from its FIFO, waiting for its node
  typedef struct packed {
    logic valid;
    logic rejoin;
    logic front;
    act_t act;
  } act_read_t;

  // Activation with the node and membership of its queue
  typedef struct packed {
    logic  valid;
    logic  rejoin;
    logic  front;
    logic  member;
    logic  away;
    logic  pending;
    logic  live;
    node_t node;
    act_t  act;
  } act_stage_t;

  typedef struct packed {
    qid_t                   qid;
    logic [WHEEL_TAG_W-1:0] tag;
    logic [TIME_W-1:0]      time_at;
  } insert_t;

  typedef struct packed {
    qid_t qid;
    logic front;
  } rejoin_t;

  typedef struct packed {
    logic valid;
    qid_t qid;
  } open_mark_t;

  // Initialization
  logic                                init_busy_r;
  qaddr_t                              init_idx_r;

  // Queue settings and creation
  logic                                qcfg_take;
  qaddr_t                              qcfg_in_addr;
  node_t                               qcfg_in_node;
  logic                                qcfg_valid_r;
  setting_request_t                    qcfg_r;
  qaddr_t                              qcfg_addr;
  logic             [  NUM_QUEUES-1:0] live_r;
  logic                                qcfg_apply;
  logic                                qcfg_looked_r;
  logic                                qcfg_create_r;
  logic                                setting_we;
  qaddr_t                              setting_waddr;
  setting_entry_t                      setting_wdata;
  setting_entry_t                      setting_rdata;

  // Lists
  qid_t                                head_r             [NUM_NODES];
  qid_t                                head_nxt           [NUM_NODES];
  qid_t                                tail_r             [NUM_NODES];
  qid_t                                tail_nxt           [NUM_NODES];
  count_t                              count_r            [NUM_NODES];
  count_t                              count_nxt          [NUM_NODES];

  // Membership, one toggle per writer
  logic             [  NUM_QUEUES-1:0] append_tog_r;
  logic             [  NUM_QUEUES-1:0] leave_tog_r;

  // Pick stage
  qid_t                                port_head          [NUM_PORTS];
  qid_t                                pick_qid;
  qaddr_t                              pick_addr;
  node_t                               pick_node;

  // Moves and migration visits
  logic             [  NUM_QUEUES-1:0] moved_r;
  logic             [  NUM_QUEUES-1:0] moved_nxt;
  count_t                              moved_count_r      [NUM_NODES];
  count_t                              moved_count_nxt    [NUM_NODES];
  logic             [   NUM_NODES-1:0] moved_held_r;
  moved_event_t                        moved_set_r;
  moved_event_t                        moved_mark_r;
  moved_event_t                        moved_clear_r;
  logic                                move_set;
  logic                                act_moved;
  logic                                qcfg_moved;
  logic                                move_pop;
  logic                                move_member;
  node_t                               move_node;
  logic                                migrate_valid_r;
  qid_t                                migrate_qid_r;
  logic                                migrate_load;
  logic                                fifo_load;
  logic             [ VISIT_GAP_W-1:0] visit_gap_r;
  logic                                visit_want;
  node_t                               visit_want_node;
  logic                                visit_hold_r;
  node_t                               visit_node_r;
  logic                                visit_pick;
  qid_t                                visit_qid;
  logic                                read_valid;
  qaddr_t                              read_addr;
  logic                                upd_visit_r;
  logic                                upd_moved;
  logic                                upd_migrate;
  logic                                upd_keep;
  logic                                evict_mark;
  logic                                evict_valid_r;
  qid_t                                evict_qid_r;
  logic                                upd_evict;

  // Update stage
  logic                                upd_valid_r;
  qid_t                                upd_qid_r;
  node_t                               upd_node_r;
  qaddr_t                              upd_addr;
  deficit_t                            deficit_rdata;
  logic             [   QUANTUM_W-1:0] upd_quantum;
  deficit_t                            upd_deficit;
  logic                                upd_served;
  logic                                upd_frozen;
  logic                                upd_gone;
  deficit_t                            upd_after_send;
  deficit_t                            upd_after_rotate;
  logic                                upd_leave;
  logic                                upd_stay;
  logic                                upd_rotate;
  deficit_t                            upd_store;
  logic                                upd_single;
  qid_t                                link_rdata;
  qid_t                                upd_next;

  // Deficit RAM writes
  deficit_write_t                      deficit_wr_r;
  deficit_write_t                      deficit_wr_prev_r;
  logic                                deficit_we;
  qaddr_t                              deficit_waddr;
  deficit_t                            deficit_wdata;
  deficit_write_t                      deficit_wr;

  // Link RAM writes
  link_write_t                         rotate_wr_r;
  link_write_t                         rotate_wr_nxt;
  link_write_t                         link_wr;
  link_write_t                         link_wr_prev_r;

  // Activations
  logic                                act_fifo_full;
  logic                                act_fifo_empty;
  logic             [$bits(act_t)-1:0] act_fifo_data;
  act_t                                act_fifo_head;
  logic                                act_load;
  act_read_t                           act_read_r;
  logic                                act_advance;
  qaddr_t                              act_read_addr;
  node_t                               act_node_rdata;
  node_t                               setting_node_wdata;
  act_stage_t                          act_r;
  act_t                                act_head;
  qaddr_t                              act_addr;
  node_t                               act_node;
  logic                                act_member;
  logic                                act_needs_link;
  logic                                act_blocked;
  logic                                act_pop;
  logic                                act_append;
  logic                                act_joins;

  // Queues out of their lists: in flight or in the wheel, whether they hold
  // packets, whether their wheel wait was cut and whether they return to the
  // front. These stay flip-flops because the replies, the expiry and the
  // activation stage each read them for a different queue in one cycle.
  logic             [  NUM_QUEUES-1:0] away_r;
  logic             [  NUM_QUEUES-1:0] wheel_r;
  logic             [  NUM_QUEUES-1:0] pending_r;
  logic             [  NUM_QUEUES-1:0] cut_r;
  logic             [  NUM_QUEUES-1:0] front_r;
  logic [WHEEL_TAG_W-1:0]              tag_r              [NUM_QUEUES];
  logic             [  NUM_QUEUES-1:0] stale_r;
  logic                                expire_current;
  logic                                stale_drop;
  logic                                set_refile;
  logic                                set_rejoin_valid_r;
  qid_t                                set_rejoin_qid_r;
  logic                                set_push;
  logic                                upd_front;
  logic                                upd_base_serve;
  logic                                upd_slot_lost;
  logic                                upd_void;
  logic                                upd_void_leave;
  logic                                upd_cold;
  logic                                upd_away;
  logic                                upd_sent_pos;
  deficit_t                            upd_sent;
  logic                                open_take;
  logic                                closed_take;
  logic                                expire_take;
  logic                                expire_rejoin;
  logic                                rejoin_push;
  rejoin_t                             rejoin_push_data;
  logic                                rejoin_full;
  logic                                rejoin_empty;
  logic [$clog2(REJOIN_DEPTH+1)-1:0]   rejoin_count;
  rejoin_t                             rejoin_head;
  logic                                act_front;
  logic                                front_hold_nxt;
  node_t                               front_node_nxt;
  logic                                front_hold_r;
  node_t                               front_node_r;
  logic                                rejoin_load;
  logic                                insert_full;
  logic                                insert_empty;
  logic [$clog2(INSERT_DEPTH+1)-1:0]   insert_count;
  insert_t                             insert_head;
  logic                                replies_backed_up;
  logic                                act_rejoin_append;
  logic [TIME_W-1:0]                   insert_push_time;
  open_mark_t                          open_mark_r        [1:OPEN_MARK_DELAY+1];
  logic                                upd_opening;
  logic                                upd_void_stay;
  logic                                upd_park;
  logic [TIME_W-1:0]                   park_time;
  logic                                park_full;
  logic                                park_empty;
  logic [$clog2(PARK_DEPTH+1)-1:0]     park_count;
  insert_t                             park_head;
  logic             [NEXT_W-1:0]       hold_left_r        [NUM_NODES];
  logic             [NEXT_W-1:0]       hold_left_nxt      [NUM_NODES];
  logic                                upd_foresee;
  logic             [   NUM_NODES-1:0] backlog_r;
  logic             [   NUM_NODES-1:0] held_r;
  logic                                upd_foresee_ok;
  logic                                upd_serve_stays;
  logic                                upd_serve_park;
  logic                                upd_parks;

  // Update stage seen with a same-cycle append to its own list
  logic                                upd_alone;
  qid_t                                upd_after;
  qaddr_t                              upd_tail;

  // Dequeue stage
  logic                                deq_valid_r;
  qid_t                                deq_qid_r;
  node_t                               deq_node_r;
  len_t                                deq_len_r;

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

  // Queue settings. A create writes one quantum into the deficit RAM, whose
  // write port belongs to the update, so picks are held while a request
  // waits. The request is registered, its queue's live bit is looked up in
  // the next cycle, and it is applied and acknowledged in the first cycle
  // after that with no deficit write-back.
  // The request completes when it is applied, so that an activation of a
  // queue just created always finds its node written.
  assign o_qcfg_ready = qcfg_apply;
  // A delete waits until its queue has left its class list.
  assign qcfg_in_addr = qaddr_t'(i_qcfg.qid);
  assign qcfg_in_node = node_of(i_qcfg.port, i_qcfg.cls);
  assign qcfg_take = i_qcfg_valid && !init_busy_r && !qcfg_valid_r
      && (i_qcfg.enable
          || !(append_tog_r[qaddr_t'(i_qcfg.qid)] ^ leave_tog_r[qaddr_t'(i_qcfg.qid)]));
  assign qcfg_addr = qaddr_t'(qcfg_r.qid);
  assign qcfg_apply = qcfg_looked_r && !deficit_wr_r.valid;
  assign o_pick_enable = !init_busy_r && !qcfg_valid_r && !i_pick_hold && !visit_hold_r
      && !i_shaper_hold && !replies_backed_up;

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

  assign setting_we = init_busy_r || qcfg_apply;
  assign setting_waddr = init_busy_r ? init_idx_r : qcfg_addr;
  assign setting_wdata = init_busy_r ? '0 : qcfg_r.setting;

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(setting_entry_t))
  ) u_setting_ram (
      .i_clk  (i_clk),
      .i_re   (read_valid),
      .i_raddr(read_addr),
      .o_rdata(setting_rdata),
      .i_we   (setting_we),
      .i_waddr(setting_waddr),
      .i_wdata(setting_wdata)
  );

  // Pick stage. The head is muxed per port first, in parallel with the port
  // arbitration, to keep the pick path short.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_head
    assign port_head[port] = head_r[node_of(port_t'(port), i_port_cls[port])];
  end

  assign pick_qid = port_head[i_pick_port];
  assign pick_addr = qaddr_t'(pick_qid);
  assign pick_node = node_of(i_pick_port, i_port_cls[i_pick_port]);

  assign o_peek_valid = i_pick_valid;
  assign o_peek_qid = pick_qid;
  assign o_look_valid = i_pick_valid;
  assign o_look_qid = pick_qid;

  // A visit takes a held slot, never the node picked in the cycle before,
  // and reads the head's state as a pick does but asks the queue manager
  // nothing.
  assign visit_pick = visit_hold_r && count_r[visit_node_r] != '0
      && !(upd_valid_r && upd_node_r == visit_node_r);
  assign visit_qid = head_r[visit_node_r];
  assign read_valid = i_pick_valid || visit_pick;
  assign read_addr = visit_hold_r ? qaddr_t'(visit_qid) : pick_addr;

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(DEFICIT_W)
  ) u_deficit_ram (
      .i_clk  (i_clk),
      .i_re   (read_valid),
      .i_raddr(read_addr),
      .o_rdata(deficit_rdata),
      .i_we   (deficit_we),
      .i_waddr(deficit_waddr),
      .i_wdata(deficit_wdata)
  );

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(QID_W)
  ) u_link_ram (
      .i_clk  (i_clk),
      .i_re   (read_valid),
      .i_raddr(read_addr),
      .o_rdata(link_rdata),
      .i_we   (link_wr.valid),
      .i_waddr(link_wr.addr),
      .i_wdata(link_wr.data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
      upd_visit_r <= 1'b0;
      upd_qid_r   <= '0;
      upd_node_r  <= '0;
    end else begin
      upd_valid_r <= read_valid;
      upd_visit_r <= visit_pick;
      upd_qid_r   <= visit_hold_r ? visit_qid : pick_qid;
      upd_node_r  <= visit_hold_r ? visit_node_r : pick_node;
    end
  end

  // Update stage. The RAM read missed the deficit written in the pick cycle,
  // which can belong to this queue two cycles back, so it is forwarded.
  assign upd_addr = qaddr_t'(upd_qid_r);
  assign upd_deficit = deficit_wr_prev_r.valid && deficit_wr_prev_r.addr == upd_addr
      ? deficit_wr_prev_r.data : deficit_rdata;
  assign upd_quantum = setting_rdata.quantum;

  // Head loop: subtract and choice. A queue that a flush has emptied leaves
  // without service, and the frozen queue rotates with its deficit kept.
  assign upd_frozen = i_frozen_valid && upd_qid_r == i_frozen_qid;
  assign upd_moved = moved_r[upd_addr]
      || moved_set_r.valid && moved_set_r.addr == upd_addr
      || moved_mark_r.valid && moved_mark_r.addr == upd_addr;
  assign upd_gone = upd_valid_r && !upd_visit_r && !i_peek_present;
  assign upd_base_serve = upd_valid_r && !upd_visit_r && upd_deficit > 0 && i_peek_present
      && !upd_frozen && !upd_moved;
  assign upd_slot_lost = i_shaped && i_open && i_hot && i_busy;
  assign upd_served = upd_base_serve && (!i_shaped || i_open) && !upd_slot_lost;
  assign upd_evict = evict_valid_r && upd_qid_r == evict_qid_r;
  assign upd_migrate = upd_valid_r && upd_moved && !upd_gone && !upd_frozen
      && (!migrate_valid_r || migrate_load || upd_evict);
  // A closed bucket voids the pick. A bucket that opens within a few cycles
  // of its last charge keeps the queue listed, and it rotates with its
  // deficit kept; any other goes out to wait for its open cycle. A served
  // queue that is cold leaves while its refill is computed. A hot charge
  // that finds the refill stages taken by a cold one is voided the same way.
  assign upd_void = upd_base_serve && i_shaped && (!i_open || upd_slot_lost);
  assign upd_void_leave = upd_base_serve && i_shaped && !i_open && !i_soon && !upd_opening;
  assign upd_park = upd_void && !upd_void_leave && i_soon && !upd_single
      && i_open_wait > SOON_WAIT_W'(2);
  assign upd_sent = upd_deficit - deficit_t'(i_peek_len);
  assign upd_sent_pos = upd_sent > 0;
  assign upd_cold = upd_served && i_shaped && !i_hot && i_peek_more;
  assign upd_away = upd_void_leave || upd_parks
      || upd_served && i_shaped && (!i_hot || !i_peek_more);
  assign upd_keep = (upd_frozen || upd_moved || upd_visit_r || upd_void) && !upd_gone;
  assign upd_after_send = upd_served ? upd_sent : upd_deficit;
  // This sum can wrap only when the queue stays, where it is not used
  assign upd_after_rotate = upd_after_send + deficit_t'(upd_quantum);
  assign upd_leave = upd_served && !i_peek_more || upd_gone || upd_migrate || upd_void_leave
      || upd_parks || upd_cold;
  // A voided queue whose bucket opens soon keeps its place at the head, and
  // its class is held out of the class stage until the open cycle. In a
  // class with other queues it goes to the wheel instead, so that the class
  // serves the others meanwhile, and comes back to the front.
  assign upd_void_stay = upd_void && !upd_void_leave && !upd_park;
  assign upd_serve_stays = upd_served && i_peek_more && upd_sent_pos && !upd_cold;
  assign upd_stay = upd_serve_stays && !upd_serve_park || upd_void_stay;
  assign upd_rotate = upd_valid_r && !upd_leave && !upd_stay;

  // A queue leaving its list keeps a debt and drops a positive remainder, and
  // the quantum of its next visit is added now, so an activation never writes
  // the deficit.
  always_comb begin
    if (upd_stay || upd_cold && upd_sent_pos || upd_serve_park) begin
      upd_store = upd_after_send;
    end else if (upd_keep) begin
      upd_store = upd_deficit;
    end else if (upd_leave && upd_after_send > 0) begin
      upd_store = deficit_t'(upd_quantum);
    end else begin
      upd_store = upd_after_rotate;
    end
  end

  // Operation on the bucket: the charge of a served shaped queue, or a
  // refresh for a queue going out whose last charge has no reply coming
  assign o_op_valid = upd_served && i_shaped || upd_void_leave && !i_reply_due;
  assign o_op_charge = upd_served;
  assign o_op_reply = upd_away && !upd_serve_park;
  // A queue sent to the wheel with its charge takes no closed reply, which
  // could come after the wheel has already returned it
  assign o_op_late = !upd_serve_park;
  // A queue that goes out with deficit left keeps its turn, and comes back to
  // the front of its class. From the wheel only a queue that closed with
  // deficit left does so, because a front append holds its class for a
  // cycle, which a class of many cold queues coming back cannot afford.
  assign upd_front = upd_void_leave || upd_parks || upd_cold && upd_sent_pos;
  assign o_op_front = upd_front;
  assign o_op_len = i_peek_len;
  assign o_op_port = upd_node_r[NODE_W-1-:PORT_W];

  assign o_pop_valid = upd_served;
  assign o_pop_qid = upd_qid_r;
  assign o_upd_served = upd_served;
  assign o_upd_len = i_peek_len;
  assign o_upd_empties = upd_leave && upd_alone;

  // Link of the head, with the write of the pick cycle forwarded
  assign upd_single = count_r[upd_node_r] == count_t'(1);
  assign upd_next = link_wr_prev_r.valid && link_wr_prev_r.addr == upd_addr
      ? link_wr_prev_r.data : link_rdata;

  // Deficit write-back, one cycle after the update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_wr_r      <= '0;
      deficit_wr_prev_r <= '0;
    end else begin
      deficit_wr_r <= '{valid: upd_valid_r, addr: upd_addr, data: upd_store};
      deficit_wr_prev_r <= deficit_wr;
    end
  end

  always_comb begin
    deficit_wr = deficit_wr_r;
    if (init_busy_r) begin
      deficit_wr = '{valid: 1'b1, addr: init_idx_r, data: '0};
    end else if (qcfg_apply && qcfg_create_r) begin
      deficit_wr = '{valid: 1'b1, addr: qcfg_addr, data: deficit_t'(qcfg_r.setting.quantum)};
    end
  end

  assign deficit_we = deficit_wr.valid;
  assign deficit_waddr = deficit_wr.addr;
  assign deficit_wdata = deficit_wr.data;

  // Activations
  gtm_fifo #(
      .DEPTH(ACT_FIFO_DEPTH),
      .WIDTH($bits(act_t))
  ) u_act_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_act_valid && o_act_ready),
      .i_data (i_act),
      .o_full (act_fifo_full),
      .i_pop  (fifo_load),
      .o_data (act_fifo_data),
      .o_empty(act_fifo_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // The activation count is not needed, only full and empty
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_act_ready = !act_fifo_full && !init_busy_r;
  assign act_fifo_head = act_t'(act_fifo_data);

  // An activation carries only its queue, so its node is read from a copy of
  // the settings that holds port and class. The read is repeated every cycle
  // while the activation waits, because read data lasts one cycle only.
  assign act_advance = act_read_r.valid && (!act_r.valid || act_pop);
  assign migrate_load = migrate_valid_r && (!act_read_r.valid || act_advance);
  assign rejoin_load = !migrate_load && !rejoin_empty && (!act_read_r.valid || act_advance);
  assign fifo_load = !migrate_load && !rejoin_load && !act_fifo_empty
      && (!act_read_r.valid || act_advance);
  assign act_load = migrate_load || rejoin_load || fifo_load;
  always_comb begin
    if (migrate_load) begin
      act_read_addr = qaddr_t'(migrate_qid_r);
    end else if (rejoin_load) begin
      act_read_addr = qaddr_t'(rejoin_head.qid);
    end else if (fifo_load) begin
      act_read_addr = qaddr_t'(act_fifo_head.qid);
    end else begin
      act_read_addr = qaddr_t'(act_read_r.act.qid);
    end
  end
  assign setting_node_wdata = node_of(setting_wdata.port, setting_wdata.cls);

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(NODE_W)
  ) u_node_ram (
      .i_clk  (i_clk),
      .i_re   (act_load || act_read_r.valid),
      .i_raddr(act_read_addr),
      .o_rdata(act_node_rdata),
      .i_we   (setting_we || move_pop),
      .i_waddr(move_pop ? act_addr : setting_waddr),
      .i_wdata(move_pop ? move_node : setting_node_wdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_read_r <= '0;
    end else if (migrate_load) begin
      act_read_r <= '{
          valid: 1'b1,
          rejoin: 1'b0,
          front: 1'b0,
          act: '{op: ACT_QUEUE, qid: migrate_qid_r, port: '0, cls: '0}
      };
    end else if (rejoin_load) begin
      act_read_r <= '{
          valid: 1'b1,
          rejoin: 1'b1,
          front: rejoin_head.front,
          act: '{op: ACT_QUEUE, qid: rejoin_head.qid, port: '0, cls: '0}
      };
    end else if (fifo_load) begin
      act_read_r <= '{valid: 1'b1, rejoin: 1'b0, front: 1'b0, act: act_fifo_head};
    end else if (act_advance) begin
      act_read_r.valid <= 1'b0;
    end
  end

  // The membership is looked up as the activation enters its last stage, to
  // keep that lookup out of the append. Only the activation path appends, so
  // a queue found in no list stays so. A queue found listed may leave while
  // the activation waits, but only when a flush has emptied it, and the
  // activation is then rightly dropped. Only this stage brings a queue back
  // from flight or the wheel, so what it finds out there holds too, apart
  // from the change made by the entry it follows.
  logic act_read_same;
  logic act_absorb;

  assign act_absorb = act_pop && !act_r.rejoin && !act_member && act_r.away
      && act_head.op == ACT_QUEUE;
  assign act_read_same = act_pop && act_head.qid == act_read_r.act.qid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r <= '0;
    end else if (act_advance) begin
      act_r <= '{
          valid: 1'b1,
          rejoin: act_read_r.rejoin,
          front: act_read_r.front,
          member:
          append_tog_r[qaddr_t'(act_read_r.act.qid)]
          ^
          leave_tog_r[qaddr_t'(act_read_r.act.qid)],
          away:
          act_read_same && act_r.rejoin ? 1'b0 : away_r[qaddr_t'(act_read_r.act.qid)],
          pending:
          act_read_same ? !act_r.rejoin && (act_absorb || act_r.pending)
          : pending_r[qaddr_t'(act_read_r.act.qid)],
          live: live_r[qaddr_t'(act_read_r.act.qid)],
          node: move_pop && act_head.qid == act_read_r.act.qid ? move_node : act_node_rdata,
          act: act_read_r.act
      };
    end else if (act_pop) begin
      act_r.valid <= 1'b0;
    end
  end

  assign act_head = act_r.act;
  assign act_addr = qaddr_t'(act_head.qid);
  assign act_node = act_r.node;
  assign act_member = act_r.member;
  // A queue back from a cold refill goes to the front of its list. Its node
  // is kept from being picked while it waits here, and it waits while that
  // node is being updated, so no head taken by a pick is moved.
  assign act_front = act_r.rejoin && act_r.front;
  assign act_needs_link = act_front ? count_r[act_node] != '0 : backlog_r[act_node];

  // An append waits while a rotation holds the link write port. An append to
  // an empty list writes no link.
  assign act_blocked = act_needs_link && rotate_wr_r.valid
      || act_front && (upd_valid_r && upd_node_r == act_node
                       || visit_pick && visit_node_r == act_node);

  assign front_hold_nxt = act_advance ? act_read_r.rejoin && act_read_r.front
      : act_r.valid && !act_pop && act_front;
  assign front_node_nxt = act_advance ? (move_pop && act_head.qid == act_read_r.act.qid ? move_node
      : act_node_rdata) : act_node;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_hold_r <= 1'b0;
      front_node_r <= '0;
    end else begin
      front_hold_r <= front_hold_nxt;
      front_node_r <= front_node_nxt;
    end
  end
  assign act_pop = act_r.valid && !act_blocked;
  assign act_rejoin_append = act_r.rejoin && act_r.pending && act_r.live;
  assign act_append = act_pop && !act_member && act_head.op == ACT_QUEUE
      && (act_r.rejoin ? act_rejoin_append : !act_r.away);

  // A move takes its new node at once. A queue still in its old list is
  // marked, and leaves that list at its next visit or pick. Its membership
  // is taken now, since the update of this cycle may drop it.
  assign move_pop = act_pop && act_head.op == ACT_MOVE;
  assign move_node = node_of(act_head.port, act_head.cls);
  assign move_member = (append_tog_r[act_addr] ^ leave_tog_r[act_addr])
      && !(upd_leave && upd_addr == act_addr) && act_node != move_node;
  assign o_move_done = move_pop;

  // The node is read from its own RAM, so the settings copy of it is not read
  logic unused_setting_node;

  assign unused_setting_node = ^{setting_rdata.port, setting_rdata.cls};

  // A delete waits for its queue to leave its class list, which a flush has
  // emptied. The queue is marked like a moved one, so that the visits reach it
  // even when its class is never picked, and it leaves without activation.
  assign evict_mark = i_qcfg_valid && !i_qcfg.enable && !init_busy_r && !evict_valid_r
      && (append_tog_r[qcfg_in_addr] ^ leave_tog_r[qcfg_in_addr])
      && !(upd_leave && upd_addr == qcfg_in_addr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evict_valid_r <= 1'b0;
      evict_qid_r   <= '0;
    end else if (evict_mark) begin
      evict_valid_r <= 1'b1;
      evict_qid_r   <= i_qcfg.qid;
    end else if (upd_leave && upd_evict) begin
      evict_valid_r <= 1'b0;
    end
  end

  // Moved flags and per-class counts. Every change is registered first and
  // applied in the next cycle, to keep the 4,096 flag enables and the count
  // arithmetic off the path from the queue manager's read. Until then the
  // flag is forwarded from the registered change. A flag that is cleared
  // belongs to a queue that just left its list, so nothing reads it in the
  // cycle before the clear lands.
  assign act_moved = moved_r[act_addr]
      || moved_set_r.valid && moved_set_r.addr == act_addr
      || moved_mark_r.valid && moved_mark_r.addr == act_addr;
  assign qcfg_moved = moved_r[qcfg_in_addr]
      || moved_set_r.valid && moved_set_r.addr == qcfg_in_addr
      || moved_mark_r.valid && moved_mark_r.addr == qcfg_in_addr;
  assign move_set = move_pop && move_member && !act_moved;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moved_set_r   <= '0;
      moved_mark_r  <= '0;
      moved_clear_r <= '0;
    end else begin
      moved_set_r   <= '{valid: move_set, addr: act_addr, node: act_node};
      moved_mark_r  <= '{
          valid: evict_mark && !qcfg_moved,
          addr: qcfg_in_addr,
          node: qcfg_in_node
      };
      moved_clear_r <= '{valid: upd_leave && upd_moved, addr: upd_addr, node: upd_node_r};
    end
  end

  always_comb begin
    moved_nxt = moved_r;
    if (moved_set_r.valid) begin
      moved_nxt[moved_set_r.addr] = 1'b1;
    end
    if (moved_mark_r.valid) begin
      moved_nxt[moved_mark_r.addr] = 1'b1;
    end
    if (moved_clear_r.valid) begin
      moved_nxt[moved_clear_r.addr] = 1'b0;
    end
  end

  for (genvar node = 0; node < NUM_NODES; node++) begin : g_moved_count
    logic [1:0] gained;

    assign gained = 2'(moved_set_r.valid && moved_set_r.node == node_t'(node))
        + 2'(moved_mark_r.valid && moved_mark_r.node == node_t'(node));
    assign moved_count_nxt[node] = moved_count_r[node] + count_t'(gained)
        - count_t'(moved_clear_r.valid && moved_clear_r.node == node_t'(node));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moved_r <= '0;
      moved_held_r <= '0;
      for (int node = 0; node < NUM_NODES; node++) begin
        moved_count_r[node] <= '0;
      end
    end else begin
      moved_r <= moved_nxt;
      for (int node = 0; node < NUM_NODES; node++) begin
        moved_count_r[node] <= moved_count_nxt[node];
        moved_held_r[node]  <= moved_count_nxt[node] != '0;
      end
    end
  end

  // A migrating queue waits here for the activation path, ahead of the FIFO
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      migrate_valid_r <= 1'b0;
      migrate_qid_r   <= '0;
    end else if (upd_migrate && !upd_evict) begin
      migrate_valid_r <= 1'b1;
      migrate_qid_r   <= upd_qid_r;
    end else if (migrate_load) begin
      migrate_valid_r <= 1'b0;
    end
  end

  // Migration visits, in turn over the nodes that hold moved queues: the
  // first such node after the last one visited, else the lowest
  always_comb begin
    visit_want = 1'b0;
    visit_want_node = '0;
    for (int node = NUM_NODES - 1; node >= 0; node--) begin
      if (moved_held_r[node]) begin
        visit_want = 1'b1;
        visit_want_node = node_t'(node);
      end
    end
    for (int node = NUM_NODES - 1; node >= 0; node--) begin
      if (moved_held_r[node] && node_t'(node) > visit_node_r) begin
        visit_want_node = node_t'(node);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visit_gap_r  <= '0;
      visit_hold_r <= 1'b0;
      visit_node_r <= '0;
    end else begin
      visit_hold_r <= visit_want && visit_gap_r == '0 && !visit_hold_r;
      if (visit_want && visit_gap_r == '0 && !visit_hold_r) begin
        visit_node_r <= visit_want_node;
      end
      if (visit_want && visit_gap_r == '0 && !visit_hold_r) begin
        visit_gap_r <= VISIT_GAP_W'(VISIT_PERIOD - 2);
      end else if (visit_gap_r != '0) begin
        visit_gap_r <= visit_gap_r - 1'b1;
      end
    end
  end

  // An append to the list being updated goes in first, so the update finds
  // the new queue behind the tail. A lone head then has a successor that the
  // link RAM does not hold yet, and a rotating head goes behind the new queue.
  assign act_joins = act_append && upd_valid_r && upd_node_r == act_node;
  assign upd_alone = upd_single && !act_joins;
  assign upd_after = act_joins && upd_single ? act_head.qid : upd_next;
  assign upd_tail  = act_joins ? qaddr_t'(act_head.qid) : qaddr_t'(tail_r[upd_node_r]);

  // List heads, tails and member counts
  always_comb begin
    head_nxt      = head_r;
    tail_nxt      = tail_r;
    count_nxt     = count_r;
    rotate_wr_nxt = '0;

    if (act_append && act_front) begin
      head_nxt[act_node] = act_head.qid;
      if (!act_needs_link) begin
        tail_nxt[act_node] = act_head.qid;
      end
      count_nxt[act_node] = count_r[act_node] + 1'b1;
    end else if (act_append) begin
      if (!act_needs_link) begin
        head_nxt[act_node] = act_head.qid;
      end
      tail_nxt[act_node]  = act_head.qid;
      count_nxt[act_node] = count_r[act_node] + 1'b1;
    end

    if (upd_rotate && !upd_alone) begin
      head_nxt[upd_node_r] = upd_after;
      tail_nxt[upd_node_r] = upd_qid_r;
      rotate_wr_nxt = '{valid: 1'b1, addr: upd_tail, data: upd_qid_r};
    end
    if (upd_leave) begin
      if (!upd_alone) begin
        head_nxt[upd_node_r] = upd_after;
      end
      count_nxt[upd_node_r] = act_joins ? count_r[upd_node_r] : count_r[upd_node_r] - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int node = 0; node < NUM_NODES; node++) begin
        head_r[node]  <= '0;
        tail_r[node]  <= '0;
        count_r[node] <= '0;
      end
      rotate_wr_r <= '0;
    end else begin
      head_r      <= head_nxt;
      tail_r      <= tail_nxt;
      count_r     <= count_nxt;
      rotate_wr_r <= rotate_wr_nxt;
    end
  end

  // Class holds. The count is set so that the first pick after the hold
  // has its update in the open cycle. A deferred charge holds its class for
  // one cycle, so the next update of its queue finds its result. A queue
  // that would stay at the head after its charge holds its class as its
  // foreseen open cycle says, which saves the voided pick, or with other
  // queues in its class goes to the wheel at once.
  assign upd_foresee_ok = upd_serve_stays && i_shaped && i_next_valid
      && i_next_wait > NEXT_W'(2) && i_peek_len >= len_t'(FORESEE_LEN);
  assign upd_foresee = upd_foresee_ok && upd_single;
  assign upd_serve_park = upd_foresee_ok && !upd_single;
  assign upd_parks = upd_park || upd_serve_park;

  always_comb begin
    // A setting fills its bucket, so every hold ends at once rather than
    // look up the class of the queue
    for (int node = 0; node < NUM_NODES; node++) begin
      hold_left_nxt[node] = hold_left_r[node] != '0 && !i_set_done ? hold_left_r[node] - 1'b1
          : '0;
    end
    if (upd_void_stay && i_soon && i_open_wait > SOON_WAIT_W'(1)) begin
      hold_left_nxt[upd_node_r] = NEXT_W'(i_open_wait) - NEXT_W'(2);
    end
    if (upd_foresee) begin
      hold_left_nxt[upd_node_r] = i_next_wait - NEXT_W'(2);
    end else if (upd_served && i_shaped && i_hot && i_defer) begin
      hold_left_nxt[upd_node_r] = NEXT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int node = 0; node < NUM_NODES; node++) begin
        hold_left_r[node] <= '0;
      end
    end else begin
      hold_left_r <= hold_left_nxt;
    end
  end

  // Backlog flags kept beside the counts, for the start of the pick path.
  // A held class is masked only on the way out, since appends read the
  // flags as they are.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_r <= '0;
      held_r    <= '0;
    end else begin
      for (int node = 0; node < NUM_NODES; node++) begin
        backlog_r[node] <= count_nxt[node] != '0 && !(visit_pick && node_t'(node) == visit_node_r)
            && !(front_hold_nxt && node_t'(node) == front_node_nxt);
        held_r[node] <= hold_left_nxt[node] != '0;
      end
    end
  end

  assign o_backlog = backlog_r & ~held_r;

  // Membership
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      append_tog_r <= '0;
      leave_tog_r  <= '0;
    end else begin
      if (act_append) begin
        append_tog_r[act_addr] <= !append_tog_r[act_addr];
      end
      if (upd_leave) begin
        leave_tog_r[upd_addr] <= !leave_tog_r[upd_addr];
      end
    end
  end

  // Queues out of their lists. The update sends a queue out, a bucket reply
  // or an expiry brings it back through the activation path, and an
  // activation that finds it out is remembered until then.
  assign open_take = i_open_valid && away_r[qaddr_t'(i_open_qid)]
      && !wheel_r[qaddr_t'(i_open_qid)];
  assign closed_take = i_closed_valid && away_r[qaddr_t'(i_closed_qid)]
      && !wheel_r[qaddr_t'(i_closed_qid)];
  // An expiry whose tag is not its queue's current one is stale, left by a
  // setting that brought the queue back early, and is dropped.
  assign expire_current = i_expire_tag == tag_r[qaddr_t'(i_expire_qid)];
  assign stale_drop = i_expire_valid && !expire_current;
  assign expire_rejoin = !cut_r[qaddr_t'(i_expire_qid)];
  assign o_expire_ready = !expire_current
      || !set_rejoin_valid_r && (expire_rejoin ? !rejoin_full && !open_take : i_refresh_ready);
  assign expire_take = i_expire_valid && o_expire_ready && expire_current;
  assign o_refresh_valid = i_expire_valid && expire_current && !expire_rejoin && !set_rejoin_valid_r;
  assign o_refresh_qid = i_expire_qid;
  assign set_push = set_rejoin_valid_r && !open_take;
  assign rejoin_push = open_take || expire_take && expire_rejoin || set_push;
  always_comb begin
    if (open_take) begin
      rejoin_push_data = '{qid: i_open_qid, front: i_open_front};
    end else if (set_push) begin
      rejoin_push_data = '{qid: set_rejoin_qid_r, front: front_r[qaddr_t'(set_rejoin_qid_r)]};
    end else begin
      rejoin_push_data = '{qid: i_expire_qid, front: front_r[qaddr_t'(i_expire_qid)]};
    end
  end

  // A setting of a queue that waits in the wheel brings it back at once: the
  // bucket is full again. Its tag changes, so that its entry in the wheel
  // is dropped when it returns. A queue in flight meets the setting through
  // its closed reply, which then names a past cycle. While that stale entry
  // is still out, a further setting leaves the queue in the wheel until its
  // own entry returns. With one tag bit, flipping the tag again would file
  // the queue under the node of the stale entry, which would then return as
  // a current one.
  assign set_refile = i_set_done && wheel_r[qaddr_t'(i_set_qid)]
      && !(expire_take && i_expire_qid == i_set_qid)
      && (!stale_r[qaddr_t'(i_set_qid)] || stale_drop && i_expire_qid == i_set_qid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_rejoin_valid_r <= 1'b0;
      set_rejoin_qid_r   <= '0;
    end else if (set_refile) begin
      set_rejoin_valid_r <= 1'b1;
      set_rejoin_qid_r   <= i_set_qid;
    end else if (set_push) begin
      set_rejoin_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        tag_r[queue] <= '0;
      end
    end else if (set_refile) begin
      tag_r[qaddr_t'(i_set_qid)] <= tag_r[qaddr_t'(i_set_qid)] + 1'b1;
    end
  end

  // Queues with a stale entry out in the wheel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
    end else begin
      if (stale_drop) begin
        stale_r[qaddr_t'(i_expire_qid)] <= 1'b0;
      end
      if (set_refile) begin
        stale_r[qaddr_t'(i_set_qid)] <= 1'b1;
      end
    end
  end

  // Queues back from the wheel, whose buckets open when the mark leaves.
  // The update keeps such a queue listed, also one cycle after the mark
  // left, while the bucket flag is written.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= OPEN_MARK_DELAY + 1; stage++) begin
        open_mark_r[stage] <= '0;
      end
    end else begin
      open_mark_r[1] <= '{valid: expire_take && expire_rejoin, qid: i_expire_qid};
      for (int stage = 2; stage <= OPEN_MARK_DELAY + 1; stage++) begin
        open_mark_r[stage] <= open_mark_r[stage-1];
      end
    end
  end

  always_comb begin
    upd_opening = 1'b0;
    for (int stage = 1; stage <= OPEN_MARK_DELAY + 1; stage++) begin
      if (open_mark_r[stage].valid && open_mark_r[stage].qid == upd_qid_r) begin
        upd_opening = 1'b1;
      end
    end
  end

  assign o_opened_valid = open_mark_r[OPEN_MARK_DELAY].valid;
  assign o_opened_qid = open_mark_r[OPEN_MARK_DELAY].qid;

  assign replies_backed_up = rejoin_count > $bits(rejoin_count)'(REJOIN_LIMIT)
      || insert_count > $bits(insert_count)'(INSERT_LIMIT)
      || park_count > $bits(park_count)'(PARK_LIMIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      away_r    <= '0;
      wheel_r   <= '0;
      pending_r <= '0;
      cut_r     <= '0;
      front_r   <= '0;
    end else begin
      if (upd_away) begin
        away_r[upd_addr]    <= 1'b1;
        pending_r[upd_addr] <= i_peek_more || upd_void_leave || upd_park;
        front_r[upd_addr]   <= upd_void_leave || upd_parks;
      end
      if (upd_parks) begin
        wheel_r[upd_addr] <= 1'b1;
        cut_r[upd_addr]   <= 1'b0;
      end
      if (closed_take) begin
        wheel_r[qaddr_t'(i_closed_qid)] <= 1'b1;
        cut_r[qaddr_t'(i_closed_qid)]   <= i_closed_cut;
      end
      if (expire_take) begin
        wheel_r[qaddr_t'(i_expire_qid)] <= 1'b0;
      end
      if (set_refile) begin
        wheel_r[qaddr_t'(i_set_qid)] <= 1'b0;
        cut_r[qaddr_t'(i_set_qid)]   <= 1'b0;
      end
      if (act_pop && act_r.rejoin) begin
        away_r[act_addr]    <= 1'b0;
        pending_r[act_addr] <= 1'b0;
      end
      if (act_absorb) begin
        pending_r[act_addr] <= 1'b1;
      end
      if (qcfg_apply && qcfg_create_r) begin
        pending_r[qcfg_addr] <= 1'b0;
      end
    end
  end

  gtm_fifo #(
      .DEPTH(REJOIN_DEPTH),
      .WIDTH($bits(rejoin_t))
  ) u_rejoin_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rejoin_push),
      .i_data (rejoin_push_data),
      .o_full (rejoin_full),
      .i_pop  (rejoin_load),
      .o_data (rejoin_head),
      .o_empty(rejoin_empty),
      .o_count(rejoin_count)
  );

  gtm_fifo #(
      .DEPTH(INSERT_DEPTH),
      .WIDTH($bits(insert_t))
  ) u_insert_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (closed_take),
      .i_data ({i_closed_qid, tag_r[qaddr_t'(i_closed_qid)], insert_push_time}),
      .o_full (insert_full),
      .i_pop  (o_insert_valid && i_insert_ready && park_empty),
      .o_data (insert_head),
      .o_empty(insert_empty),
      .o_count(insert_count)
  );

  // A cut wait is filed at the cut, where the refresh takes over
  assign insert_push_time = i_closed_cut ? i_closed_time
      : i_closed_time - time_t'(REJOIN_LEAD);

  // Parked queues, filed ahead of the closed replies
  assign park_time = i_time - time_t'(REJOIN_LEAD)
      + (upd_serve_park ? time_t'(i_next_wait) : time_t'(i_open_wait));

  gtm_fifo #(
      .DEPTH(PARK_DEPTH),
      .WIDTH($bits(insert_t))
  ) u_park_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (upd_parks),
      .i_data ({upd_qid_r, tag_r[upd_addr], park_time}),
      .o_full (park_full),
      .i_pop  (i_insert_ready && !park_empty),
      .o_data (park_head),
      .o_empty(park_empty),
      .o_count(park_count)
  );

  assign o_insert_valid = !park_empty || !insert_empty;
  assign o_insert_qid = park_empty ? insert_head.qid : park_head.qid;
  assign o_insert_tag = park_empty ? insert_head.tag : park_head.tag;
  assign o_insert_time = park_empty ? insert_head.time_at : park_head.time_at;

  // Link write port. A rotation was registered in the cycle before, so it
  // goes ahead of the activation decided now.
  always_comb begin
    link_wr = '0;
    if (init_busy_r) begin
      link_wr = '{valid: 1'b1, addr: init_idx_r, data: '0};
    end else if (rotate_wr_r.valid) begin
      link_wr = rotate_wr_r;
    end else if (act_append && act_needs_link && act_front) begin
      link_wr = '{valid: 1'b1, addr: act_addr, data: head_r[act_node]};
    end else if (act_append && act_needs_link) begin
      link_wr = '{valid: 1'b1, addr: qaddr_t'(tail_r[act_node]), data: act_head.qid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_wr_prev_r <= '0;
    end else begin
      link_wr_prev_r <= link_wr;
    end
  end

  // Dequeue stage, where the bucket charges will also be made
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deq_valid_r <= 1'b0;
      deq_qid_r   <= '0;
      deq_node_r  <= '0;
      deq_len_r   <= '0;
    end else begin
      deq_valid_r <= upd_served;
      deq_qid_r   <= upd_qid_r;
      deq_node_r  <= upd_node_r;
      deq_len_r   <= i_peek_len;
    end
  end

  assign o_deq_valid = i_pop_desc_valid;
  assign o_deq = '{
          qid: deq_qid_r,
          port: deq_node_r[NODE_W-1-:PORT_W],
          cls: deq_node_r[CLASS_W-1:0],
          desc: i_pop_desc
      };

`ifndef SYNTHESIS
  // Checks
  logic [NUM_QUEUES-1:0] member_set;
  int member_total;
  logic [NUM_NODES-1:0] member_nodes;

  assign member_set = append_tog_r ^ leave_tog_r;

  logic [NUM_NODES-1:0] held_nodes;

  always_comb begin
    for (int node = 0; node < NUM_NODES; node++) begin
      held_nodes[node] = hold_left_r[node] != '0;
    end
  end

  always_comb begin
    member_total = 0;
    for (int node = 0; node < NUM_NODES; node++) begin
      member_total += int'(count_r[node]);
      member_nodes[node] = count_r[node] != '0;
    end
  end

  a_backlog_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_backlog == (member_nodes & ~(NUM_NODES'(upd_visit_r) << upd_node_r)
      & ~(NUM_NODES'(front_hold_r) << front_node_r) & ~held_nodes));

  a_visit_only_in_held_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) visit_pick |-> !i_pick_valid);

  // A flag whose clear is pending belongs to a queue that has just left
  logic [NUM_QUEUES-1:0] moved_leaving;
  int moved_total;

  always_comb begin
    moved_leaving = '0;
    if (moved_clear_r.valid) begin
      moved_leaving[moved_clear_r.addr] = 1'b1;
    end
    moved_total = 0;
    for (int node = 0; node < NUM_NODES; node++) begin
      moved_total += int'(moved_count_r[node]);
    end
  end

  a_moved_only_members :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (moved_r & ~member_set & ~moved_leaving) == '0);

  a_moved_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) moved_total == $countones(moved_r));

  a_cleared_flag_was_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      moved_clear_r.valid |-> moved_r[moved_clear_r.addr]);

  a_migration_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_valid_r && upd_moved && !upd_gone && !upd_frozen |-> upd_migrate || !upd_leave);

  a_members_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) member_total == $countones(member_set));

  for (genvar node = 0; node < NUM_NODES; node++) begin : g_list_checks
    a_single_head_is_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[node] == count_t'(1) |-> head_r[node] == tail_r[node]);

    a_long_head_not_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[node] > count_t'(1) |-> head_r[node] != tail_r[node]);

    a_ends_are_members :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[node] != '0 |-> member_set[qaddr_t'(head_r[node])]
        && member_set[qaddr_t'(tail_r[node])]);
  end

  a_listed_not_away :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (member_set & away_r) == '0);

  a_wheel_only_away :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wheel_r & ~away_r) == '0);

  a_pending_only_away :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pending_r & ~away_r) == '0);

  a_away_from_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd_away |-> upd_leave);

  a_served_bucket_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd_served && i_shaped |-> i_open);

  a_expire_from_wheel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_expire_valid && expire_current |-> wheel_r[qaddr_t'(i_expire_qid)]);

  a_stale_drop_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stale_drop |-> stale_r[qaddr_t'(i_expire_qid)]);

  a_opened_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_set_done |-> int'(i_set_qid) < NUM_QUEUES)
      and (i_expire_valid |-> int'(i_expire_qid) < NUM_QUEUES));

  a_one_set_rejoin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) set_refile |-> !set_rejoin_valid_r);

  a_rejoin_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rejoin_push |-> !rejoin_full);

  a_insert_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (closed_take |-> !insert_full) and (upd_parks |-> !park_full));

  a_one_reply_each :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(open_take && closed_take && i_open_qid == i_closed_qid));

  a_act_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act_valid && !o_act_ready |=> i_act_valid && $stable(
      i_act
  ));

  a_qcfg_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qcfg_valid && !o_qcfg_ready |=> i_qcfg_valid && $stable(
      i_qcfg
  ));

  a_append_not_member :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_append |-> !(append_tog_r[act_addr] ^ leave_tog_r[act_addr]));

  a_qid_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_act_valid |-> int'(i_act.qid) < NUM_QUEUES)
      and (i_qcfg_valid |-> int'(i_qcfg.qid) < NUM_QUEUES));

  a_one_link_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(rotate_wr_r.valid && act_append && act_needs_link));

  // Only an append behind a lone head writes the head's link, after its read
  a_no_link_write_to_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_valid_r && link_wr.valid |-> link_wr.addr != upd_addr || (act_joins && upd_single));

  a_no_deficit_write_to_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_valid_r && deficit_wr_r.valid |-> deficit_wr_r.addr != upd_addr);

  a_picked_head_backlogged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick_valid |-> count_r[pick_node] != '0 && !init_busy_r);

  a_served_queue_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_valid_r |-> live_r[upd_addr] && upd_quantum != '0);

  // Node of each queue as settings and moves give it
  node_t node_shadow[NUM_QUEUES];

  always_ff @(posedge i_clk) begin
    if (setting_we) begin
      node_shadow[setting_waddr] <= setting_node_wdata;
    end
    if (move_pop) begin
      node_shadow[act_addr] <= move_node;
    end
  end

  a_served_queue_in_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_served |-> node_shadow[upd_addr] == upd_node_r);


  a_length_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_served |-> i_peek_len != '0 && i_peek_len <= len_t'(MTU_BYTES));

  a_pop_after_peek :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop_valid |-> $past(
      o_peek_valid
  ) && o_pop_qid == $past(
      o_peek_qid
  ));

  a_desc_follows_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_desc_valid == deq_valid_r);

  a_desc_length_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop_desc_valid |-> i_pop_desc.length == deq_len_r);

`endif

endmodule
