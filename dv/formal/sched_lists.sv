// Formal harness of the decision pipeline: the class active lists, and the
// service of unshaped backlogged queues within a bound
module sched_lists_formal
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES   = 4,
    parameter int USED_PORTS   = 2,
    parameter int USED_CLASSES = 2,
    parameter int QUANTUM      = 1500,
    parameter int PKT_LEN      = 1000,
    parameter int SERVICE_BOUND = 6,
    parameter bit SERVICE       = 1'b0
) (
    input logic  i_clk,
    input logic  i_enq_valid,
    input qid_t  i_enq_qid,
    input logic  i_qcfg_valid,
    input qcfg_t i_qcfg
);

  localparam int QUEUE_W = $clog2(NUM_QUEUES);
  localparam int TIME_W = 16;
  localparam int PKT_CNT_W = 2;
  localparam int WAIT_W = 8;

  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [PKT_CNT_W-1:0] pkt_cnt_t;

  // Reset in the first cycle only
  logic rst_n_r = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
  end

  // Every class weighted with one quantum, every port enabled, no pause and
  // no shaping
  cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      cfg.port[port].enable = 1'b1;
    end
    for (int node = 0; node < NUM_NODES; node++) begin
      cfg.node[node].strict  = 1'b0;
      cfg.node[node].quantum = QUANTUM_W'(QUANTUM);
    end
  end

  logic [TIME_W-1:0] time_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      time_r <= '0;
    end else begin
      time_r <= time_r + 1'b1;
    end
  end

  logic         queue_set_ready;
  logic         act_valid;
  act_t         act;
  logic         act_ready;
  logic         qcfg_ready;
  logic         peek_valid;
  qid_t         peek_qid;
  len_t         peek_len;
  logic         peek_more;
  logic         peek_present;
  logic         pop_valid;
  qid_t         pop_qid;
  logic         pop_desc_valid;
  desc_t        pop_desc;
  logic         move_done;
  logic         deq_valid;
  deq_t         deq;
  logic         pend_free_valid;
  node_t        pend_free_node;
  logic         charge_valid;
  node_t        charge_node;
  len_t         charge_len;
  logic         charge_committed;
  logic         init_done;

  gtm_sched #(
      .NUM_QUEUES(NUM_QUEUES),
      .TIME_W    (TIME_W)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n_r),
      .i_cfg             (cfg),
      .i_time            (time_r),
      .i_queue_set_valid (1'b0),
      .i_queue_set       ('0),
      .o_queue_set_ready (queue_set_ready),
      .i_act_valid       (act_valid),
      .i_act             (act),
      .o_act_ready       (act_ready),
      .i_qcfg_valid      (i_qcfg_valid),
      .i_qcfg            (i_qcfg),
      .o_qcfg_ready      (qcfg_ready),
      .o_peek_valid      (peek_valid),
      .o_peek_qid        (peek_qid),
      .i_peek_len        (peek_len),
      .i_peek_more       (peek_more),
      .i_peek_present    (peek_present),
      .o_pop_valid       (pop_valid),
      .o_pop_qid         (pop_qid),
      .i_pop_desc_valid  (pop_desc_valid),
      .i_pop_desc        (pop_desc),
      .i_frozen_valid    (1'b0),
      .i_frozen_qid      ('0),
      .i_pick_hold       (1'b0),
      .o_move_done       (move_done),
      .i_pause           ('0),
      .i_cir_ok          ('0),
      .i_eir_ok          ('1),
      .i_port_ok         ('1),
      .o_deq_valid       (deq_valid),
      .o_deq             (deq),
      .i_pend_free_valid (pend_free_valid),
      .i_pend_free_node  (pend_free_node),
      .o_charge_valid    (charge_valid),
      .o_charge_node     (charge_node),
      .o_charge_len      (charge_len),
      .o_charge_committed(charge_committed),
      .o_init_done       (init_done)
  );

  // Queue manager: packets per queue, one enqueue per cycle ordered before the
  // pop of that cycle, and an activation for an enqueue that finds its queue
  // empty. Every packet is PKT_LEN bytes.
  logic     [NUM_QUEUES-1:0] created_r;
  pkt_cnt_t                  packets_r [NUM_QUEUES];
  logic     [NUM_QUEUES-1:0] act_wait_r;
  logic                      act_valid_r;
  queue_t                    act_queue_r;
  logic                      peek_valid_r;
  queue_t                    peek_queue_r;
  logic                      pop_valid_r;
  queue_t                    enq_queue;
  queue_t                    pop_queue;
  logic                      enq_take;
  logic                      qcfg_take;
  pkt_cnt_t                  seen;
  logic     [NUM_QUEUES-1:0] act_wait_nxt;
  logic                      act_load;
  queue_t                    act_next;

  assign enq_queue = queue_t'(i_enq_qid);
  assign pop_queue = queue_t'(pop_qid);
  assign enq_take = i_enq_valid && created_r[enq_queue] && packets_r[enq_queue] != '1;
  assign qcfg_take = i_qcfg_valid && qcfg_ready;
  assign seen = packets_r[peek_queue_r] + pkt_cnt_t'(enq_take && enq_queue == peek_queue_r);
  assign peek_present = seen != '0;
  assign peek_more = seen > pkt_cnt_t'(1);
  assign peek_len = len_t'(PKT_LEN);
  assign act_valid = act_valid_r;
  assign act = '{op: ACT_QUEUE, qid: qid_t'(act_queue_r), port: '0, cls: '0};

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      created_r    <= '0;
      act_wait_r   <= '0;
      act_valid_r  <= 1'b0;
      peek_valid_r <= 1'b0;
      pop_valid_r  <= 1'b0;
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        packets_r[queue] <= '0;
      end
    end else begin
      peek_valid_r <= peek_valid;
      pop_valid_r  <= pop_valid;
      if (qcfg_take) begin
        created_r[queue_t'(i_qcfg.qid)] <= 1'b1;
      end
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        packets_r[queue] <= packets_r[queue]
            + pkt_cnt_t'(enq_take && enq_queue == queue_t'(queue))
            - pkt_cnt_t'(pop_valid && pop_queue == queue_t'(queue));
      end
      act_wait_r <= act_wait_nxt;
      if (act_load) begin
        act_valid_r <= 1'b1;
        act_queue_r <= act_next;
      end else if (act_ready) begin
        act_valid_r <= 1'b0;
      end
    end
  end

  // Activations wait in queue order, and each is held until taken
  always_comb begin
    act_wait_nxt = act_wait_r;
    act_next = '0;
    for (int queue = NUM_QUEUES - 1; queue >= 0; queue--) begin
      if (act_wait_r[queue]) begin
        act_next = queue_t'(queue);
      end
    end
    act_load = (!act_valid_r || act_ready) && act_wait_r != '0;
    if (act_load) begin
      act_wait_nxt[act_next] = 1'b0;
    end
    if (enq_take && packets_r[enq_queue] == '0) begin
      act_wait_nxt[enq_queue] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (peek_valid) begin
      peek_queue_r <= queue_t'(peek_qid);
    end
  end

  assign pop_desc_valid = pop_valid_r;

  always_comb begin
    pop_desc = '0;
    pop_desc.length = len_t'(PKT_LEN);
  end

  // Egress: every pending entry is freed in the cycle after its decision
  logic  deq_valid_r;
  node_t deq_node_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      deq_valid_r <= 1'b0;
    end else begin
      deq_valid_r <= deq_valid;
    end
    deq_node_r <= node_of(deq.port, deq.cls);
  end

  assign pend_free_valid = deq_valid_r;
  assign pend_free_node  = deq_node_r;

  // Commands create each queue once, on a used port and class, with one
  // quantum
  always_comb begin
    if (rst_n_r) begin
      assume (!i_qcfg_valid || (32'(i_qcfg.qid) < NUM_QUEUES && i_qcfg.enable
          && !created_r[queue_t'(i_qcfg.qid)] && 32'(i_qcfg.port) < USED_PORTS
          && 32'(i_qcfg.cls) < USED_CLASSES && i_qcfg.quantum == QUANTUM_W'(QUANTUM)));
      assume (!i_enq_valid || 32'(i_enq_qid) < NUM_QUEUES);
    end
  end

  // Class lists as the scheduler holds them, with the link write of a
  // rotation registered in the cycle before applied. Queues are created on
  // the used ports and classes only, so every other list must stay empty.
  localparam int STEPS = NUM_QUEUES;

  qid_t                  link   [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] member;
  logic [NUM_QUEUES-1:0] listed;
  logic                  lists_ok;
  qid_t                  walk;
  node_t                 node;

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      link[queue] = u_dut.u_queue_sched.u_loop.u_link_ram.g_array.mem_r[queue];
    end
    if (u_dut.u_queue_sched.u_loop.rotate_wr_r.valid) begin
      link[u_dut.u_queue_sched.u_loop.rotate_wr_r.addr] = u_dut.u_queue_sched.u_loop.rotate_wr_r.data;
    end
    member = u_dut.u_queue_sched.u_away.append_tog_r ^ u_dut.u_queue_sched.u_away.leave_tog_r;
  end

  // Every listed queue is reached once from its head, the walk of count
  // entries ends at the tail, and the listed queues are exactly the members
  // and none of them is in flight or in the wheel
  always_comb begin
    lists_ok = 1'b1;
    listed = '0;
    walk = '0;
    node = '0;
    for (int other = 0; other < NUM_NODES; other++) begin
      if (32'(other % NUM_CLASSES) >= USED_CLASSES || 32'(other / NUM_CLASSES) >= USED_PORTS) begin
        lists_ok = lists_ok && u_dut.u_queue_sched.u_loop.count_r[other] == '0;
      end
    end
    for (int port = 0; port < USED_PORTS; port++) begin
      for (int cls = 0; cls < USED_CLASSES; cls++) begin
        node = node_of(port_t'(port), class_t'(cls));
        lists_ok = lists_ok && 32'(u_dut.u_queue_sched.u_loop.count_r[node]) <= NUM_QUEUES;
        walk = u_dut.u_queue_sched.u_loop.head_r[node];
        for (int step = 0; step < STEPS; step++) begin
          if (32'(step) < 32'(u_dut.u_queue_sched.u_loop.count_r[node])) begin
            lists_ok = lists_ok && 32'(walk) < NUM_QUEUES && !listed[queue_t'(walk)];
            listed[queue_t'(walk)] = 1'b1;
            if (32'(step) + 1 == 32'(u_dut.u_queue_sched.u_loop.count_r[node])) begin
              lists_ok = lists_ok && walk == u_dut.u_queue_sched.u_loop.tail_r[node];
            end
            walk = link[queue_t'(walk)];
          end
        end
      end
    end
    lists_ok = lists_ok && listed == member && (listed & u_dut.u_queue_sched.u_away.away_r) == '0
        && (u_dut.u_queue_sched.u_away.wheel_r & ~u_dut.u_queue_sched.u_away.away_r) == '0;
  end

  // Queues the scheduler holds: from the activation it takes to the pop
  // that finds no more packets
  logic [NUM_QUEUES-1:0] holds_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      holds_r <= '0;
    end else begin
      if (pop_valid && !peek_more) begin
        holds_r[pop_queue] <= 1'b0;
      end
      if (act_valid && act_ready) begin
        holds_r[act_queue_r] <= 1'b1;
      end
    end
  end

  // Cycles each held queue has waited since its last pop
  logic [NUM_QUEUES-1:0] popped_r;
  logic [    WAIT_W-1:0] waited_r[NUM_QUEUES];

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      popped_r <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (pop_valid && pop_queue == queue_t'(queue)) begin
          popped_r[queue] <= 1'b1;
        end else if (!holds_r[queue]) begin
          popped_r[queue] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (!rst_n_r || !holds_r[queue] || !popped_r[queue]
          || (pop_valid && pop_queue == queue_t'(queue))) begin
        waited_r[queue] <= '0;
      end else if (waited_r[queue] != '1) begin
        waited_r[queue] <= waited_r[queue] + 1'b1;
      end
    end
  end

  // Pops of other queues since each queue's last pop
  logic [1:0] others_r[NUM_QUEUES];

  always_ff @(posedge i_clk) begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (!rst_n_r || (pop_valid && pop_queue == queue_t'(queue))) begin
        others_r[queue] <= '0;
      end else if (pop_valid && others_r[queue] != '1) begin
        others_r[queue] <= others_r[queue] + 1'b1;
      end
    end
  end

  logic served_ok;

  always_comb begin
    served_ok = 1'b1;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      served_ok = served_ok && 32'(waited_r[queue]) <= SERVICE_BOUND;
    end
  end

  // Depth reached: a queue popped a second time, popped again after two
  // pops of another queue, and popped at the end of the bound
  logic popped_again;
  logic waited_visit;
  logic waited_bound;

  always_comb begin
    popped_again = 1'b0;
    waited_visit = 1'b0;
    waited_bound = 1'b0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      popped_again = popped_again || (pop_valid && pop_queue == queue_t'(queue) && popped_r[queue]);
      waited_visit = waited_visit || (pop_valid && pop_queue == queue_t'(queue) && popped_r[queue]
          && others_r[queue] >= 2'd2);
      waited_bound = waited_bound || (pop_valid && pop_queue == queue_t'(queue)
          && 32'(waited_r[queue]) == SERVICE_BOUND);
    end
  end

  if (SERVICE) begin : g_service
    always_comb begin
      if (rst_n_r) begin
        a_served_in_bound : assert (served_ok);
        c_popped_again : cover (popped_again);
        c_waited_visit : cover (waited_visit);
        c_waited_bound : cover (waited_bound);
      end
    end
  end else begin : g_lists
    always_comb begin
      if (rst_n_r) begin
        a_lists : assert (lists_ok);
      end
    end
  end

endmodule
