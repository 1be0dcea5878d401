// Class lists and head loop of the queue stage. Each (port, class) node
// keeps an active list of queues, head and tail in flip-flops and links in a
// RAM, and the head queue is served by deficit round robin in its surplus
// form. The head picked in cycle t reads its deficit, quantum and link, and
// the update in t+1 serves it, keeps it at the head, rotates it to the tail
// or drops it from the list. A shaped queue is served only while its bucket
// is open, and a queue whose bucket opens soon stays at the head while its
// class is held until the open cycle.
module gtm_queue_sched_loop
  import gtm_pkg::*;
#(
    parameter  int NUM_QUEUES  = 4096,
    parameter  int SOON_WAIT_W = 4,
    parameter  int NEXT_W      = 5,
    localparam int QADDR_W     = $clog2(NUM_QUEUES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Initialization walk and the create of a queue
    input  logic                 i_init_busy,
    input  logic [  QADDR_W-1:0] i_init_idx,
    input  logic                 i_qcfg_apply,
    input  logic                 i_qcfg_create,
    input  logic [  QADDR_W-1:0] i_qcfg_addr,
    input  logic [QUANTUM_W-1:0] i_qcfg_quantum,
    output logic                 o_deficit_busy,

    // Pick from the class stage, cycle t
    input  logic                               i_pick_valid,
    input  port_t                              i_pick_port,
    input  logic  [NUM_PORTS-1:0][CLASS_W-1:0] i_port_cls,
    output logic  [NUM_NODES-1:0]              o_backlog,

    // Read of the picked or visited head, and its quantum
    output logic                 o_read_valid,
    output logic [  QADDR_W-1:0] o_read_addr,
    input  logic [QUANTUM_W-1:0] i_quantum,

    // Visit offered for a cycle without a pick
    input logic  i_visit_offer,
    input node_t i_visit_node,

    // Update of that pick, cycle t+1
    output qid_t  o_upd_qid,
    output node_t o_upd_node,
    output logic  o_upd_served,
    output len_t  o_upd_len,
    output logic  o_upd_empties,
    output logic  o_upd_leave,
    output logic  o_upd_migrate,
    output logic  o_upd_away,
    output logic  o_upd_void_leave,
    output logic  o_upd_park,
    output logic  o_upd_parks,
    output logic  o_upd_serve_park,
    output logic  o_upd_later,
    input  logic  i_upd_moved,
    input  logic  i_upd_evict,
    input  logic  i_upd_opening,
    input  logic  i_migrate_valid,
    input  logic  i_migrate_load,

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

    // Queue frozen by a flush
    input logic i_frozen_valid,
    input qid_t i_frozen_qid,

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
    input  logic                    i_set_done,
    input  qid_t                    i_set_qid,

    // Append from the activation stage
    input  logic  i_act_append,
    input  logic  i_act_front,
    input  node_t i_act_node,
    input  qid_t  i_act_qid,
    output logic  o_act_blocked,

    // Node kept out of the picks while a queue waits to go to its front
    input logic  i_front_hold_nxt,
    input node_t i_front_node_nxt
);

  localparam int COUNT_W = $clog2(NUM_QUEUES + 1);
  // The foreseen open cycle assumes a next charge no larger than that of a
  // packet of this length
  localparam int FORESEE_LEN = 64;

  typedef logic [QADDR_W-1:0] qaddr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic signed [DEFICIT_W-1:0] deficit_t;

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

  qaddr_t                         act_addr;

  // Lists
  qid_t                           head_r            [NUM_NODES];
  qid_t                           head_nxt          [NUM_NODES];
  qid_t                           tail_r            [NUM_NODES];
  qid_t                           tail_nxt          [NUM_NODES];
  count_t                         count_r           [NUM_NODES];
  count_t                         count_nxt         [NUM_NODES];

  // Pick stage and visits
  qid_t                           port_head         [NUM_PORTS];
  qid_t                           pick_qid;
  qaddr_t                         pick_addr;
  node_t                          pick_node;
  logic                           visit_pick;
  qid_t                           visit_qid;
  logic                           read_valid;
  qaddr_t                         read_addr;

  // Update stage
  logic                           upd_valid_r;
  logic                           upd_visit_r;
  qid_t                           upd_qid_r;
  node_t                          upd_node_r;
  qaddr_t                         upd_addr;
  deficit_t                       deficit_rdata;
  logic           [QUANTUM_W-1:0] upd_quantum;
  deficit_t                       upd_deficit;
  logic                           upd_served;
  logic                           upd_frozen;
  logic                           upd_gone;
  logic                           upd_migrate;
  logic                           upd_keep;
  deficit_t                       upd_after_send;
  deficit_t                       upd_after_rotate;
  logic                           upd_leave;
  logic                           upd_stay;
  logic                           upd_rotate;
  deficit_t                       upd_store;
  logic                           upd_single;
  qid_t                           link_rdata;
  qid_t                           upd_next;
  logic                           upd_front;
  logic                           upd_base_serve;
  logic                           upd_slot_lost;
  logic                           upd_void;
  logic                           upd_void_leave;
  logic                           upd_beyond;
  logic                           upd_cold;
  logic                           upd_far;
  logic                           upd_away;
  logic                           upd_sent_pos;
  deficit_t                       upd_sent;
  logic                           upd_void_stay;
  logic                           upd_park;
  logic                           upd_parks;
  logic                           upd_foresee;
  logic                           upd_foresee_ok;
  logic                           upd_serve_stays;
  logic                           upd_serve_park;

  // Deficit RAM writes
  deficit_write_t                 deficit_wr_r;
  deficit_write_t                 deficit_wr_prev_r;
  logic                           deficit_we;
  qaddr_t                         deficit_waddr;
  deficit_t                       deficit_wdata;
  deficit_write_t                 deficit_wr;

  // Link RAM writes
  link_write_t                    rotate_wr_r;
  link_write_t                    rotate_wr_nxt;
  link_write_t                    link_wr;
  link_write_t                    link_wr_prev_r;

  // Appends
  logic                           act_needs_link;
  logic                           act_blocked;
  logic                           act_joins;

  // Class holds and backlog
  logic           [   NEXT_W-1:0] hold_left_r       [NUM_NODES];
  logic           [   NEXT_W-1:0] hold_left_nxt     [NUM_NODES];
  logic           [NUM_NODES-1:0] backlog_r;
  logic           [NUM_NODES-1:0] held_r;

  // Update stage seen with a same-cycle append to its own list
  logic                           upd_alone;
  qid_t                           upd_after;
  qaddr_t                         upd_tail;

  // Dequeue stage
  logic                           deq_valid_r;
  qid_t                           deq_qid_r;
  node_t                          deq_node_r;
  len_t                           deq_len_r;

  assign act_addr = qaddr_t'(i_act_qid);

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

  // A visit takes a slot without a pick, never the node picked in the cycle
  // before, and reads the head's state as a pick does but asks the queue
  // manager nothing.
  assign visit_pick = i_visit_offer && !i_pick_valid && count_r[i_visit_node] != '0
      && !(upd_valid_r && upd_node_r == i_visit_node);
  assign visit_qid = head_r[i_visit_node];
  assign read_valid = i_pick_valid || visit_pick;
  assign read_addr = i_pick_valid ? pick_addr : qaddr_t'(visit_qid);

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
      upd_qid_r   <= i_pick_valid ? pick_qid : visit_qid;
      upd_node_r  <= i_pick_valid ? pick_node : i_visit_node;
    end
  end

  // Update stage. The RAM read missed the deficit written in the pick cycle,
  // which can belong to this queue two cycles back, so it is forwarded.
  assign upd_addr = qaddr_t'(upd_qid_r);
  assign upd_deficit = deficit_wr_prev_r.valid && deficit_wr_prev_r.addr == upd_addr
      ? deficit_wr_prev_r.data : deficit_rdata;
  assign upd_quantum = i_quantum;

  // Head loop: subtract and choice. A queue that a flush has emptied leaves
  // without service, and the frozen queue rotates with its deficit kept.
  assign upd_frozen = i_frozen_valid && upd_qid_r == i_frozen_qid;
  assign upd_gone = upd_valid_r && !upd_visit_r && !i_peek_present;
  assign upd_base_serve = upd_valid_r && !upd_visit_r && upd_deficit > 0 && i_peek_present
      && !upd_frozen && !i_upd_moved;
  assign upd_slot_lost = i_shaped && i_open && i_hot && i_busy;
  assign upd_served = upd_base_serve && (!i_shaped || i_open) && !upd_slot_lost;
  assign upd_migrate = upd_valid_r && i_upd_moved && !upd_gone && !upd_frozen
      && (!i_migrate_valid || i_migrate_load || i_upd_evict);
  // A closed bucket voids the pick. A bucket that opens within a few cycles
  // of its last charge keeps the queue listed, and it rotates with its
  // deficit kept; any other goes out to wait for its open cycle. A served
  // queue that is cold leaves while its refill is computed. A hot charge
  // that finds the refill stages taken by a cold one is voided the same way.
  // A hot charge whose foreseen open cycle lies beyond the soon window
  // leaves as a cold one does, because its next pick would only be voided.
  assign upd_void = upd_base_serve && i_shaped && (!i_open || upd_slot_lost);
  assign upd_beyond = upd_base_serve && i_shaped && !i_open && !i_soon && !i_upd_opening;
  assign upd_void_leave = upd_beyond && !i_later;
  // A void whose bucket opens after the soon window, at a cycle that the
  // result of the charge already gives, parks the queue in the wheel at once.
  // The closed reply would come too late for a wait of up to 30 cycles.
  assign upd_park = upd_void && !upd_void_leave
      && (upd_beyond && i_later || i_soon && !upd_single && i_open_wait > SOON_WAIT_W'(2));
  assign upd_sent = upd_deficit - deficit_t'(i_peek_len);
  assign upd_sent_pos = upd_sent > 0;
  assign upd_far = i_hot && i_next_far && i_peek_len >= len_t'(FORESEE_LEN);
  assign upd_cold = upd_served && i_shaped && (!i_hot || upd_far) && i_peek_more;
  assign upd_away = upd_void_leave || upd_parks || upd_cold
      || upd_served && i_shaped && !i_peek_more;
  assign upd_keep = (upd_frozen || i_upd_moved || upd_visit_r || upd_void) && !upd_gone;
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
  // A queue with no packet left, or one that goes to another class, empties
  // its class. One that leaves for its bucket still holds packets and comes
  // back, so its class keeps its deficit and its turn, unless its charge
  // foresees the bucket closed far beyond the soon window. Such a class is
  // idle for that long and must not bank its deficit meanwhile.
  assign o_upd_empties = (upd_served && !i_peek_more || upd_gone || upd_migrate
      || upd_cold && upd_far) && upd_alone;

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
    if (i_init_busy) begin
      deficit_wr = '{valid: 1'b1, addr: i_init_idx, data: '0};
    end else if (i_qcfg_apply && i_qcfg_create) begin
      deficit_wr = '{valid: 1'b1, addr: i_qcfg_addr, data: deficit_t'(i_qcfg_quantum)};
    end
  end

  assign deficit_we = deficit_wr.valid;
  assign deficit_waddr = deficit_wr.addr;
  assign deficit_wdata = deficit_wr.data;

  // An append needs a link unless its list is empty. The backlog flags
  // cannot tell, because a visit or a front hold clears them while the list
  // still has queues.
  assign act_needs_link = count_r[i_act_node] != '0;

  // An append waits while a rotation holds the link write port. An append to
  // an empty list writes no link.
  assign act_blocked = act_needs_link && rotate_wr_r.valid
      || i_act_front && (upd_valid_r && upd_node_r == i_act_node
                       || visit_pick && i_visit_node == i_act_node);

  // An append to the list being updated goes in first, so the update finds
  // the new queue behind the tail. A lone head then has a successor that the
  // link RAM does not hold yet, and a rotating head goes behind the new queue.
  assign act_joins = i_act_append && upd_valid_r && upd_node_r == i_act_node;
  assign upd_alone = upd_single && !act_joins;
  assign upd_after = act_joins && upd_single ? i_act_qid : upd_next;
  assign upd_tail = act_joins ? qaddr_t'(i_act_qid) : qaddr_t'(tail_r[upd_node_r]);

  // List heads, tails and member counts
  always_comb begin
    head_nxt      = head_r;
    tail_nxt      = tail_r;
    count_nxt     = count_r;
    rotate_wr_nxt = '0;

    if (i_act_append && i_act_front) begin
      head_nxt[i_act_node] = i_act_qid;
      if (!act_needs_link) begin
        tail_nxt[i_act_node] = i_act_qid;
      end
      count_nxt[i_act_node] = count_r[i_act_node] + 1'b1;
    end else if (i_act_append) begin
      if (!act_needs_link) begin
        head_nxt[i_act_node] = i_act_qid;
      end
      tail_nxt[i_act_node]  = i_act_qid;
      count_nxt[i_act_node] = count_r[i_act_node] + 1'b1;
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
    // A setting fills its bucket, so the hold of the class whose head is
    // the set queue ends at once. The holds of other classes must run on,
    // because their heads' buckets are still closed.
    for (int node = 0; node < NUM_NODES; node++) begin
      hold_left_nxt[node] = hold_left_r[node] != '0 && !(i_set_done && head_r[node] == i_set_qid)
          ? hold_left_r[node] - 1'b1 : '0;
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

  // Backlog flags kept beside the counts, for the start of the pick path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_r <= '0;
      held_r    <= '0;
    end else begin
      for (int node = 0; node < NUM_NODES; node++) begin
        backlog_r[node] <= count_nxt[node] != '0 && !(visit_pick && node_t'(node) == i_visit_node)
            && !(i_front_hold_nxt && node_t'(node) == i_front_node_nxt);
        held_r[node] <= hold_left_nxt[node] != '0;
      end
    end
  end

  assign o_backlog = backlog_r & ~held_r;

  // Link write port. A rotation was registered in the cycle before, so it
  // goes ahead of the activation decided now.
  always_comb begin
    link_wr = '0;
    if (i_init_busy) begin
      link_wr = '{valid: 1'b1, addr: i_init_idx, data: '0};
    end else if (rotate_wr_r.valid) begin
      link_wr = rotate_wr_r;
    end else if (i_act_append && act_needs_link && i_act_front) begin
      link_wr = '{valid: 1'b1, addr: act_addr, data: head_r[i_act_node]};
    end else if (i_act_append && act_needs_link) begin
      link_wr = '{valid: 1'b1, addr: qaddr_t'(tail_r[i_act_node]), data: i_act_qid};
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
  assign o_deficit_busy = deficit_wr_r.valid;
  assign o_read_valid = read_valid;
  assign o_read_addr = read_addr;
  assign o_upd_qid = upd_qid_r;
  assign o_upd_node = upd_node_r;
  assign o_upd_leave = upd_leave;
  assign o_upd_migrate = upd_migrate;
  assign o_upd_away = upd_away;
  assign o_upd_void_leave = upd_void_leave;
  assign o_upd_park = upd_park;
  assign o_upd_parks = upd_parks;
  assign o_upd_serve_park = upd_serve_park;
  assign o_upd_later = upd_beyond && i_later;
  assign o_act_blocked = act_blocked;

`ifndef SYNTHESIS
  // Checks
  a_visit_only_in_held_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) visit_pick |-> !i_pick_valid);

  a_migration_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_valid_r && i_upd_moved && !upd_gone && !upd_frozen |-> upd_migrate || !upd_leave);

  for (genvar node = 0; node < NUM_NODES; node++) begin : g_list_checks
    a_single_head_is_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[node] == count_t'(1) |-> head_r[node] == tail_r[node]);

    a_long_head_not_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[node] > count_t'(1) |-> head_r[node] != tail_r[node]);
  end

  // A closing of a queue's bucket costs at most one voided pick. The bucket
  // pipeline checks that every charge finds its bucket open and the queue
  // shaper that a bucket reads closed only after a charge closed it, so a
  // queue here must have been charged since its last void of a closed
  // bucket. Voids for a lost level-stage slot find the bucket open and are
  // not counted.
  logic                  upd_closed_void;
  logic [NUM_QUEUES-1:0] void_spent_r;

  assign upd_closed_void = upd_base_serve && i_shaped && !i_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      void_spent_r <= '1;
    end else if (upd_served && i_shaped) begin
      void_spent_r[upd_addr] <= 1'b0;
    end else if (upd_closed_void) begin
      void_spent_r[upd_addr] <= 1'b1;
    end
  end

  a_one_void_per_closing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_closed_void |-> !void_spent_r[upd_addr])
  else $error("queue %0d voided again before a charge", $sampled(upd_qid_r));

  // A class is emptied only by a queue that has no packet left, that goes
  // to another class or whose bucket is foreseen closed far ahead. One that
  // leaves for its bucket otherwise keeps its class's deficit and turn.
  a_class_emptied_only_by_empty_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_upd_empties |-> i_upd_moved || !i_peek_present || upd_served && !i_peek_more
      || upd_served && i_shaped && i_hot && i_next_far);

  a_one_link_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(rotate_wr_r.valid && i_act_append && act_needs_link));

  // Only an append behind a lone head writes the head's link, after its read
  a_no_link_write_to_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_valid_r && link_wr.valid |-> link_wr.addr != upd_addr || (act_joins && upd_single));

  a_no_deficit_write_to_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_valid_r && deficit_wr_r.valid |-> deficit_wr_r.addr != upd_addr);

  a_picked_head_backlogged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick_valid |-> count_r[pick_node] != '0 && !i_init_busy);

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
