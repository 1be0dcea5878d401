// Port and class pick of the decision pipeline. Every cycle we pick one port
// round robin and one class on it: classes within their committed rate first,
// then strict-priority classes, then weighted classes by class-level deficit
// round robin. Pending packets per node are counted here, reserved at the pick
// and released by the update or by the egress.
module gtm_class_port_sched
  import gtm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // The shared record also holds settings of other units
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_enable,

    // Eligibility
    input logic [NUM_NODES-1:0]                  i_backlog,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] i_pause,
    input logic [NUM_NODES-1:0]                  i_cir_ok,
    input logic [NUM_NODES-1:0]                  i_eir_ok,
    input logic [NUM_PORTS-1:0]                  i_port_ok,

    // Pick for queue service, cycle t
    output logic                               o_pick_valid,
    output port_t                              o_pick_port,
    output logic  [NUM_PORTS-1:0][CLASS_W-1:0] o_port_cls,

    // Update of that pick, cycle t+1
    input logic i_upd_served,
    input len_t i_upd_len,
    input logic i_upd_empties,

    // Pending entries freed by the egress
    input logic  i_pend_free_valid,
    input node_t i_pend_free_node,

    // Shaper charge of each packet sent, with the tier it was picked in
    output logic  o_charge_valid,
    output node_t o_charge_node,
    output len_t  o_charge_len,
    output logic  o_charge_committed
);

  localparam int CDEF_W = DEFICIT_W + 2;
  localparam int PORT_PEND_W = $clog2(NUM_CLASSES * PEND_PER_CLASS + 1);

  typedef logic signed [CDEF_W-1:0] cdef_t;
  typedef logic [PEND_CNT_W-1:0] pend_cnt_t;
  typedef logic [NUM_CLASSES-1:0] class_set_t;

  typedef struct packed {
    logic  valid;
    node_t node;
    cdef_t value;
  } cdef_write_t;

  // Highest class of a set
  function automatic class_t highest(class_set_t set);
    class_t result;
    result = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (set[cls]) begin
        result = class_t'(cls);
      end
    end
    return result;
  endfunction

  // First class of a set at or after the pointer, wrapping around
  function automatic class_t first_from(class_set_t set, class_t pointer);
    class_set_t rotated;
    class_t offset;
    rotated = (set >> pointer) | (set << (NUM_CLASSES - int'(pointer)));
    offset  = '0;
    for (int cls = NUM_CLASSES - 1; cls >= 0; cls--) begin
      if (rotated[cls]) begin
        offset = class_t'(cls);
      end
    end
    return pointer + offset;
  endfunction

  // Registered eligibility. The shaper flags come from the shaper's own
  // registers, so that a decision's charge closes its buckets for the pick
  // after the next.
  logic        [NUM_NODES-1:0] pause_r;

  // Pending counts
  pend_cnt_t                   pend_r               [NUM_NODES];
  pend_cnt_t                   pend_nxt             [NUM_NODES];
  logic        [NUM_NODES-1:0] pend_room;
  logic        [NUM_PORTS-1:0] port_room_r;
  logic        [NUM_PORTS-1:0] port_room_tight_r;
  logic        [NUM_PORTS-1:0] port_room_nxt;
  logic        [NUM_PORTS-1:0] port_room_tight_nxt;

  // Last pick
  logic        [NUM_NODES-1:0] last_node_r;
  logic        [NUM_PORTS-1:0] last_reserve_port_r;
  logic        [NUM_PORTS-1:0] last_weighted_port_r;

  // Class deficits
  logic        [NUM_NODES-1:0] cdef_known_r;
  logic                        cdef_known_read_r;
  logic                        cdef_forward_r;
  cdef_t                       cdef_forward_value_r;
  cdef_t                       cdef_rdata;
  logic        [NUM_NODES-1:0] cpos_r;
  logic        [NUM_NODES-1:0] cqpos_r;
  class_t                      wptr_r               [NUM_PORTS];
  logic        [NUM_NODES-1:0] strict_cfg;
  cdef_write_t                 cdef_wr_r;

  // Per-port choice
  logic        [NUM_PORTS-1:0] port_has;
  class_t                      port_cls             [NUM_PORTS];
  logic        [NUM_PORTS-1:0] port_weighted;
  logic        [NUM_PORTS-1:0] port_refill;
  logic        [NUM_PORTS-1:0] port_serve;
  cdef_t                       port_quantum         [NUM_PORTS];
  logic        [NUM_PORTS-1:0] port_req;
  logic        [NUM_PORTS-1:0] port_committed;

  // Pick
  logic                        pick_any;
  logic        [NUM_PORTS-1:0] pick_port_onehot;
  port_t                       pick_port;
  class_t                      pick_cls;
  node_t                       pick_node;
  logic                        pick_serve;
  logic                        pick_weighted;
  logic                        pick_refill;
  logic        [NUM_NODES-1:0] pick_reserve_onehot;
  cdef_t                       pick_quantum;

  // Update stage
  logic                        upd_valid_r;
  logic                        upd_serve_r;
  logic                        upd_weighted_r;
  node_t                       upd_node_r;
  logic                        upd_strict_r;
  logic                        upd_committed_r;
  cdef_t                       upd_cdef;
  cdef_t                       upd_quantum_r;
  cdef_t                       upd_refill_amount_r;
  cdef_t                       upd_refill_ahead_r;
  logic                        upd_charged;
  cdef_t                       upd_cdef_sent;
  cdef_t                       upd_cdef_kept;
  cdef_t                       upd_cdefq_kept;
  cdef_t                       upd_cdef_new;
  logic                        upd_new_pos;
  logic                        upd_newq_pos;
  logic                        upd_cdef_we;
  cdef_t                       upd_cdef_store;
  logic                        upd_cpos;
  logic                        upd_cqpos;
  logic                        upd_release;

  for (genvar node = 0; node < NUM_NODES; node++) begin : g_node_cfg
    assign strict_cfg[node] = i_cfg.node[node].strict;
    assign pend_room[node]  = pend_r[node] < pend_cnt_t'(PEND_PER_CLASS);
  end

  // Eligibility inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pause_r <= '0;
    end else begin
      pause_r <= i_pause;
    end
  end

  // Class choice per port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    localparam int BASE = port * NUM_CLASSES;

    class_set_t base_set;
    class_set_t eligible;
    class_set_t cir_set;
    class_set_t strict_set;
    class_set_t weighted_set;
    class_set_t positive_set;
    logic       refill_allowed;
    logic       port_room;

    assign base_set = i_backlog[BASE+:NUM_CLASSES] & ~pause_r[BASE+:NUM_CLASSES]
        & i_eir_ok[BASE+:NUM_CLASSES] & pend_room[BASE+:NUM_CLASSES];
    assign eligible = base_set & ~last_node_r[BASE+:NUM_CLASSES];
    assign cir_set = eligible & i_cir_ok[BASE+:NUM_CLASSES];
    assign strict_set = eligible & strict_cfg[BASE+:NUM_CLASSES];
    assign weighted_set = eligible & ~strict_cfg[BASE+:NUM_CLASSES];
    assign positive_set = weighted_set & cpos_r[BASE+:NUM_CLASSES];

    // A weighted class that sent last cycle may still hold deficit that we
    // cannot see yet, so no other class starts a new turn in this cycle.
    assign refill_allowed = !(|(base_set & ~strict_cfg[BASE+:NUM_CLASSES]
        & cpos_r[BASE+:NUM_CLASSES])) && !last_weighted_port_r[port];

    always_comb begin
      port_has[port]       = 1'b1;
      port_cls[port]       = '0;
      port_weighted[port]  = 1'b0;
      port_refill[port]    = 1'b0;
      port_committed[port] = 1'b0;
      if (|cir_set) begin
        port_cls[port]       = highest(cir_set);
        port_committed[port] = 1'b1;
      end else if (|strict_set) begin
        port_cls[port] = highest(strict_set);
      end else if (|positive_set) begin
        port_cls[port]      = first_from(positive_set, wptr_r[port]);
        port_weighted[port] = 1'b1;
      end else if (|weighted_set && refill_allowed) begin
        port_cls[port]      = first_from(weighted_set, wptr_r[port]);
        port_weighted[port] = 1'b1;
        port_refill[port]   = 1'b1;
      end else begin
        port_has[port] = 1'b0;
      end
    end

    // The registered room flags miss only the pick of the last cycle
    assign port_room = last_reserve_port_r[port] ? port_room_tight_r[port] : port_room_r[port];
    assign port_req[port] = i_enable && i_cfg.enable && i_cfg.port[port].enable
        && i_port_ok[port] && port_room && port_has[port];
    assign o_port_cls[port] = port_cls[port];

    // A refill pick serves only if its class turns positive. We look that up
    // per port, beside the arbiter, so the pick's read enable does not wait
    // for a node mux behind the grant.
    assign port_serve[port] = !port_refill[port] || cqpos_r[node_of(port_t'(port), port_cls[port])];

    // Quantum of the chosen class, muxed per port like the head
    assign port_quantum[port] = cdef_t'(i_cfg.node[node_of(port_t'(port), port_cls[port])].quantum);
  end

  // Port round robin
  gtm_rr_arb #(
      .N(NUM_PORTS)
  ) u_port_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (port_req),
      .i_advance  (pick_any),
      .o_valid    (pick_any),
      .o_grant    (pick_port_onehot),
      .o_grant_idx(pick_port)
  );

  // A refill pick whose class cannot reach a positive deficit sends nothing
  // and only takes its quantum.
  assign pick_cls = port_cls[pick_port];
  assign pick_node = node_of(pick_port, pick_cls);
  assign pick_weighted = port_weighted[pick_port];
  assign pick_refill = port_refill[pick_port];
  assign pick_serve = |(pick_port_onehot & port_serve);

  assign o_pick_valid = pick_any && pick_serve;

  for (genvar node = 0; node < NUM_NODES; node++) begin : g_reserve
    assign pick_reserve_onehot[node] = pick_port_onehot[node/NUM_CLASSES]
        && port_cls[node/NUM_CLASSES] == class_t'(node % NUM_CLASSES)
        && (!port_refill[node/NUM_CLASSES] || cqpos_r[node]);
  end
  assign o_pick_port = pick_port;

  assign pick_quantum = port_quantum[pick_port];

  // Update stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r     <= 1'b0;
      upd_serve_r     <= 1'b0;
      upd_weighted_r  <= 1'b0;
      upd_node_r      <= '0;
      upd_strict_r    <= 1'b0;
      upd_committed_r <= 1'b0;
    end else begin
      upd_valid_r     <= pick_any;
      upd_serve_r     <= pick_any && pick_serve;
      upd_weighted_r  <= pick_any && pick_weighted;
      upd_node_r      <= pick_node;
      upd_strict_r    <= strict_cfg[pick_node];
      upd_committed_r <= port_committed[pick_port];
    end
  end

  // Shaper charge, from the update stage
  assign o_charge_valid     = upd_valid_r && upd_serve_r && i_upd_served;
  assign o_charge_node      = upd_node_r;
  assign o_charge_len       = i_upd_len;
  assign o_charge_committed = upd_committed_r;

  // Class deficits in RAM, read at the pick for its update. An entry never
  // written since reset reads as zero, and the deficit written back in the
  // pick's cycle may be the picked node's own, which the RAM would miss, so
  // it is forwarded.
  gtm_ram_1r1w #(
      .DEPTH(NUM_NODES),
      .WIDTH(CDEF_W)
  ) u_cdef_ram (
      .i_clk  (i_clk),
      .i_re   (pick_any),
      .i_raddr(pick_node),
      .o_rdata(cdef_rdata),
      .i_we   (cdef_wr_r.valid),
      .i_waddr(cdef_wr_r.node),
      .i_wdata(cdef_wr_r.value)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cdef_known_r <= '0;
    end else if (cdef_wr_r.valid) begin
      cdef_known_r[cdef_wr_r.node] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    cdef_known_read_r    <= cdef_known_r[pick_node];
    cdef_forward_r       <= cdef_wr_r.valid && cdef_wr_r.node == pick_node;
    cdef_forward_value_r <= cdef_wr_r.value;
  end

  always_comb begin
    if (cdef_forward_r) begin
      upd_cdef = cdef_forward_value_r;
    end else if (cdef_known_read_r) begin
      upd_cdef = cdef_rdata;
    end else begin
      upd_cdef = '0;
    end
  end

  // The quantum for the positive-after-refill flag is added ahead, so the
  // update holds two three-input adds side by side.
  always_ff @(posedge i_clk) begin
    upd_quantum_r       <= pick_quantum;
    upd_refill_amount_r <= pick_refill ? pick_quantum : '0;
    upd_refill_ahead_r  <= pick_refill ? pick_quantum <<< 1 : pick_quantum;
  end

  // Class deficit charge. The packet length and the queue stage's decision
  // arrive late, so the sums without them are formed first, the flags come
  // from comparing those sums with the length, and the decision only selects.
  assign upd_cdef_kept = upd_cdef + upd_refill_amount_r;
  assign upd_cdefq_kept = upd_cdef + upd_refill_ahead_r;
  assign upd_cdef_sent = upd_cdef_kept - cdef_t'(i_upd_len);
  assign upd_charged = upd_weighted_r && upd_serve_r && i_upd_served;
  assign upd_cdef_new = upd_charged ? upd_cdef_sent : upd_cdef_kept;
  assign upd_new_pos = upd_charged ? upd_cdef_kept > cdef_t'(i_upd_len) : upd_cdef_kept > 0;
  assign upd_newq_pos = upd_charged ? upd_cdefq_kept > cdef_t'(i_upd_len) : upd_cdefq_kept > 0;
  assign upd_release = upd_valid_r && upd_serve_r && !i_upd_served;

  // A class that empties drops a positive remainder and keeps its debt
  always_comb begin
    upd_cdef_we    = upd_valid_r && (upd_weighted_r || (upd_serve_r && i_upd_empties
        && !upd_strict_r));
    upd_cdef_store = upd_cdef_new;
    upd_cpos = upd_new_pos;
    upd_cqpos = upd_newq_pos;
    if (upd_serve_r && i_upd_empties && upd_new_pos) begin
      upd_cdef_store = '0;
      upd_cpos       = 1'b0;
      upd_cqpos      = upd_quantum_r > 0;
    end
  end

  // The flags are written at once for the next pick. The deficit itself is
  // written a cycle later to cut the fan-out from the adder, which is safe
  // because a node is updated at most every second cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpos_r    <= '0;
      cqpos_r   <= '0;
      cdef_wr_r <= '0;
    end else begin
      if (upd_cdef_we) begin
        cpos_r[upd_node_r]  <= upd_cpos;
        cqpos_r[upd_node_r] <= upd_cqpos;
      end
      cdef_wr_r <= '{valid: upd_cdef_we, node: upd_node_r, value: upd_cdef_store};
    end
  end

  // Weighted pointer, past the class just picked
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        wptr_r[port] <= '0;
      end
    end else if (pick_any && pick_weighted) begin
      wptr_r[pick_port] <= pick_cls + 1'b1;
    end
  end

  // Pending counts. The pick comes late, so it only selects between the
  // count after the releases and that count plus one.
  always_comb begin
    for (int node = 0; node < NUM_NODES; node++) begin
      pend_cnt_t released;
      released = pend_r[node];
      if (upd_release && upd_node_r == node_t'(node)) begin
        released = released - 1'b1;
      end
      if (i_pend_free_valid && i_pend_free_node == node_t'(node)) begin
        released = released - 1'b1;
      end
      pend_nxt[node] = pick_reserve_onehot[node] ? released + 1'b1 : released;
    end
  end

  // Port room from this cycle's counts, used in the next cycle
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [PORT_PEND_W-1:0] sum;
      sum = '0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (!pause_r[port*NUM_CLASSES+cls]) begin
          sum = sum + PORT_PEND_W'(pend_r[port*NUM_CLASSES+cls]);
        end
      end
      port_room_nxt[port]       = sum < PORT_PEND_W'(PEND_PER_PORT);
      port_room_tight_nxt[port] = sum < PORT_PEND_W'(PEND_PER_PORT - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int node = 0; node < NUM_NODES; node++) begin
        pend_r[node] <= '0;
      end
      port_room_r          <= '0;
      port_room_tight_r    <= '0;
      last_node_r          <= '0;
      last_reserve_port_r  <= '0;
      last_weighted_port_r <= '0;
    end else begin
      pend_r               <= pend_nxt;
      port_room_r          <= port_room_nxt;
      port_room_tight_r    <= port_room_tight_nxt;
      last_node_r          <= '0;
      last_reserve_port_r  <= '0;
      last_weighted_port_r <= '0;
      if (pick_any) begin
        last_node_r[pick_node] <= 1'b1;
        last_reserve_port_r    <= pick_serve ? pick_port_onehot : '0;
        last_weighted_port_r   <= pick_weighted ? pick_port_onehot : '0;
      end
    end
  end

`ifndef SYNTHESIS
  // Checks
  logic [NUM_NODES-1:0] past_pause_r;
  int                   pick_port_pending;

  always_ff @(posedge i_clk) begin
    past_pause_r <= pause_r;
  end

  always_comb begin
    pick_port_pending = 0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (!past_pause_r[int'(pick_port)*NUM_CLASSES+cls]) begin
        pick_port_pending += int'(pend_r[int'(pick_port)*NUM_CLASSES+cls]);
      end
    end
  end

  for (genvar node = 0; node < NUM_NODES; node++) begin : g_node_checks
    a_pend_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pend_r[node] <= pend_cnt_t'(PEND_PER_CLASS));

    a_pend_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(pend_r[node]) + int'(pick_any && pick_serve && pick_node == node_t'(node))
        >= int'(upd_release && upd_node_r == node_t'(node))
        + int'(i_pend_free_valid && i_pend_free_node == node_t'(node)));
  end

  a_pick_class_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_any && pick_serve |-> pend_r[pick_node] < pend_cnt_t'(PEND_PER_CLASS));

  a_pick_port_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_any && pick_serve |-> pick_port_pending < PEND_PER_PORT);

  a_pick_serve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_any |-> pick_serve == (!pick_refill || cqpos_r[pick_node]));

  a_class_not_picked_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_any |-> !last_node_r[pick_node]);

  a_pick_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_any |-> i_backlog[pick_node] && !pause_r[pick_node] && i_eir_ok[pick_node]);

  a_served_only_when_serving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_served |-> upd_valid_r && upd_serve_r);

  a_strict_not_refilled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_any && pick_weighted |-> !strict_cfg[pick_node]);

  // Class deficit bounds. A refill starts from a deficit that is not
  // positive, and a charge from one that is positive or that a refill made
  // positive at the quantum of the last update. A quantum can change between
  // two updates, so the floor allows for the largest one.
  localparam int QUANTUM_MAX = 2 ** QUANTUM_W - 1;

  cdef_t cdef_model_r[NUM_NODES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int node = 0; node < NUM_NODES; node++) begin
        cdef_model_r[node] <= '0;
      end
    end else if (cdef_wr_r.valid) begin
      cdef_model_r[cdef_wr_r.node] <= cdef_wr_r.value;
    end
  end

  // The RAM's answer is the deficit that a plain array would give
  cdef_t cdef_model_pick_r;

  always_ff @(posedge i_clk) begin
    cdef_model_pick_r <= cdef_wr_r.valid && cdef_wr_r.node == pick_node ? cdef_wr_r.value
        : cdef_model_r[pick_node];
  end

  a_cdef_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_valid_r |-> upd_cdef == cdef_model_pick_r);

  for (genvar node = 0; node < NUM_NODES; node++) begin : g_cdef_checks
    cdef_t cdef_now;

    assign cdef_now = cdef_wr_r.valid && cdef_wr_r.node == node_t'(node) ? cdef_wr_r.value
        : cdef_model_r[node];

    a_cdef_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(cdef_now) > -(QUANTUM_MAX + MTU_BYTES) && int'(cdef_now) <= QUANTUM_MAX);

    a_cpos_matches_cdef :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cpos_r[node] == (cdef_now > 0));
  end

  // Port round robin. A port that requests in every cycle is granted within
  // NUM_PORTS of them, which is the port factor of the service bound.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_wait_checks
    int waited_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !port_req[port] || pick_port_onehot[port]) begin
        waited_r <= 0;
      end else begin
        waited_r <= waited_r + 1;
      end
    end

    a_port_granted_in_turn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        port_req[port] && !pick_port_onehot[port] |-> waited_r < NUM_PORTS - 1);
  end

  // Weighted round robin. A class that stays positive and eligible sees at
  // most one weighted pick of each other class of its port before its own.
  for (genvar node = 0; node < NUM_NODES; node++) begin : g_class_wait_checks
    localparam int PORT = node / NUM_CLASSES;
    localparam int CLS = node % NUM_CLASSES;

    logic positive;
    logic other_pick;
    int   passed_r;

    assign positive = g_port[PORT].positive_set[CLS];
    assign other_pick = pick_any && pick_weighted && pick_port == port_t'(PORT)
        && pick_node != node_t'(node);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !positive || (pick_any && pick_node == node_t'(node))) begin
        passed_r <= 0;
      end else if (other_pick) begin
        passed_r <= passed_r + 1;
      end
    end

    a_class_picked_in_turn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        positive && other_pick |-> passed_r < NUM_CLASSES - 1);
  end
`endif

endmodule
