// Pending packets of every (port, class) node and the start gate of each port.
// Dequeued descriptors wait in one RAM, a ring of eight per node with head,
// fetch and tail pointers in flops, and each port also lists its pending
// packets by class in dequeue order. We stage the oldest packet of an unpaused
// class on every port, so the fetch engine can take it as soon as its previous
// packet is read. A staged packet goes back when its class is paused or an
// older packet becomes eligible, and a cancel rewinds its class to the head.
module gtm_egress_gate
  import gtm_pkg::*;
  import gtm_egress_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Dequeued copies
    input logic i_deq_valid,
    input deq_t i_deq,

    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] i_pause,

    // First beats that left, one cycle after they were sent
    input logic  i_started_valid,
    input node_t i_started_node,

    // Packets cancelled by the beat arbiter
    input logic   [NUM_PORTS-1:0] i_cancel,
    input class_t [NUM_PORTS-1:0] i_cancel_cls,

    // Staged packets, taken by the fetch engine
    output logic     [NUM_PORTS-1:0] o_staged_valid,
    output egr_pkt_t [NUM_PORTS-1:0] o_staged,
    input  logic     [NUM_PORTS-1:0] i_take
);

  localparam int PEND_IDX_W = $clog2(PEND_PER_CLASS);
  localparam int PEND_PTR_W = PEND_IDX_W + 1;
  localparam int PEND_DEPTH = NUM_NODES * PEND_PER_CLASS;
  localparam int LIST_DEPTH = NUM_CLASSES * PEND_PER_CLASS;
  localparam int LIST_IDX_W = $clog2(LIST_DEPTH);
  localparam int LIST_CNT_W = $clog2(LIST_DEPTH + 1);

  typedef logic [PEND_PTR_W-1:0] pend_ptr_t;
  typedef logic [LIST_DEPTH-1:0] list_vec_t;
  typedef logic [LIST_IDX_W-1:0] list_idx_t;
  typedef logic [LIST_CNT_W-1:0] list_cnt_t;

  // Every bit at or above a set bit
  function automatic list_vec_t fill_up(list_vec_t vector);
    list_vec_t result;
    result = vector;
    for (int shift = 1; shift < LIST_DEPTH; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // Every bit at or below a set bit
  function automatic list_vec_t fill_down(list_vec_t vector);
    list_vec_t result;
    result = vector;
    for (int shift = 1; shift < LIST_DEPTH; shift = shift * 2) begin
      result = result | (result >> shift);
    end
    return result;
  endfunction

  function automatic list_vec_t lowest_set(list_vec_t vector);
    return vector & ~(fill_up(vector) << 1);
  endfunction

  function automatic list_vec_t highest_set(list_vec_t vector);
    return vector & ~(fill_down(vector) >> 1);
  endfunction

  function automatic pend_ptr_t distance(pend_ptr_t later, pend_ptr_t earlier);
    return later - earlier;
  endfunction

  // Node pointers
  pend_ptr_t head_r[NUM_NODES];
  pend_ptr_t fetch_r[NUM_NODES];
  pend_ptr_t tail_r[NUM_NODES];

  // Staged packet of each port
  logic [NUM_PORTS-1:0] staged_valid_r;
  logic [NUM_PORTS-1:0] staged_ready_r;
  class_t [NUM_PORTS-1:0] staged_cls_r;
  egr_pkt_t [NUM_PORTS-1:0] staged_r;

  // Per-port list results
  logic [NUM_PORTS-1:0] cand_any;
  class_t [NUM_PORTS-1:0] cand_cls;
  logic [NUM_PORTS-1:0] drop;

  // Staging pipeline
  logic [NUM_PORTS-1:0] stage_req;
  logic [NUM_PORTS-1:0] stage_grant;
  logic stage_fire;
  port_t stage_port;
  logic s1_valid_r;
  port_t s1_port_r;
  deq_t pend_rdata;
  egr_pkt_t pend_packet;
  logic [PEND_IDX_W-1:0] cand_fetch[NUM_PORTS];
  logic [NODE_W+PEND_IDX_W-1:0] stage_raddr;

  node_t arrive_node;

  assign arrive_node = node_of(i_deq.port, i_deq.cls);

  // Pending RAM
  gtm_ram_1r1w #(
      .DEPTH(PEND_DEPTH),
      .WIDTH($bits(deq_t))
  ) u_pend_ram (
      .i_clk  (i_clk),
      .i_re   (stage_fire),
      .i_raddr(stage_raddr),
      .o_rdata(pend_rdata),
      .i_we   (i_deq_valid),
      .i_waddr({arrive_node, tail_r[arrive_node][PEND_IDX_W-1:0]}),
      .i_wdata(i_deq)
  );

  // Node pointers
  for (genvar node = 0; node < NUM_NODES; node++) begin : g_node
    localparam int PORT = node / NUM_CLASSES;
    localparam int CLS = node % NUM_CLASSES;

    logic arrive;
    logic started;
    logic cancel;
    logic unstage;
    logic stage;

    assign arrive  = i_deq_valid && arrive_node == node_t'(node);
    assign started = i_started_valid && i_started_node == node_t'(node);
    assign cancel  = i_cancel[PORT] && i_cancel_cls[PORT] == class_t'(CLS);
    assign unstage = drop[PORT] && staged_cls_r[PORT] == class_t'(CLS);
    assign stage   = stage_grant[PORT] && cand_cls[PORT] == class_t'(CLS);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_r[node]  <= '0;
        fetch_r[node] <= '0;
        tail_r[node]  <= '0;
      end else begin
        if (arrive) begin
          tail_r[node] <= tail_r[node] + 1'b1;
        end
        if (started) begin
          head_r[node] <= head_r[node] + 1'b1;
        end

        // A cancel in the cycle a first beat is retired skips that packet
        if (cancel) begin
          fetch_r[node] <= head_r[node] + pend_ptr_t'(started);
        end else if (unstage) begin
          fetch_r[node] <= fetch_r[node] - 1'b1;
        end else if (stage) begin
          fetch_r[node] <= fetch_r[node] + 1'b1;
        end
      end
    end
  end

  // Per-port lists and staged packets
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    class_t list_cls_r[LIST_DEPTH];
    class_t list_cls_nxt[LIST_DEPTH];
    list_vec_t list_fetched_r;
    list_vec_t list_fetched_nxt;
    list_vec_t fetched_mid;
    list_cnt_t list_count_r;
    list_cnt_t list_count_nxt;
    list_cnt_t count_mid;

    list_vec_t in_list;
    list_vec_t cand;
    list_vec_t cand_first;
    list_vec_t staged_match;
    list_vec_t staged_pos;
    list_vec_t started_match;
    list_vec_t started_pos;
    list_vec_t cancel_match;
    list_vec_t shift;

    logic arrive;
    logic started;
    logic stage;
    logic s1_here;
    logic staged_paused;
    logic older_cand;

    assign arrive  = i_deq_valid && i_deq.port == port_t'(port);
    assign started = i_started_valid && i_started_node[NODE_W-1:CLASS_W] == port_t'(port);
    assign stage   = stage_grant[port];
    assign s1_here = s1_valid_r && s1_port_r == port_t'(port);

    // Element matches
    always_comb begin
      cand = '0;
      staged_match = '0;
      started_match = '0;
      cancel_match = '0;
      for (int index = 0; index < LIST_DEPTH; index++) begin
        in_list[index] = list_cnt_t'(index) < list_count_r;
        cand[index] = in_list[index] && !list_fetched_r[index] && !i_pause[port][list_cls_r[index]];
        staged_match[index] = in_list[index] && list_fetched_r[index] &&
            list_cls_r[index] == staged_cls_r[port];
        started_match[index] = in_list[index] && list_cls_r[index] == i_started_node[CLASS_W-1:0];
        cancel_match[index] = in_list[index] && list_cls_r[index] == i_cancel_cls[port];
      end
    end

    assign cand_first  = lowest_set(cand);
    assign staged_pos  = highest_set(staged_match);
    assign started_pos = lowest_set(started_match);

    // Oldest candidate
    always_comb begin
      cand_cls[port] = '0;
      for (int index = 0; index < LIST_DEPTH; index++) begin
        cand_cls[port] = cand_cls[port] | (cand_first[index] ? list_cls_r[index] : '0);
      end
    end

    assign cand_any[port] = |cand;

    // The staged packet goes back if its class is paused or an older one waits
    assign staged_paused = i_pause[port][staged_cls_r[port]];
    assign older_cand = |(cand & ~fill_up(staged_pos));
    assign drop[port] = staged_valid_r[port] && (staged_paused || older_cand);

    assign stage_req[port] = cand_any[port] && (!staged_valid_r[port] || i_take[port]);

    // List update
    always_comb begin
      fetched_mid = list_fetched_r;
      if (stage) begin
        fetched_mid = fetched_mid | cand_first;
      end
      if (drop[port]) begin
        fetched_mid = fetched_mid & ~staged_pos;
      end
      if (i_cancel[port]) begin
        fetched_mid = fetched_mid & ~cancel_match;
      end

      shift = started ? fill_up(started_pos) : '0;
      for (int index = 0; index < LIST_DEPTH - 1; index++) begin
        list_cls_nxt[index] = shift[index] ? list_cls_r[index+1] : list_cls_r[index];
        list_fetched_nxt[index] = shift[index] ? fetched_mid[index+1] : fetched_mid[index];
      end
      list_cls_nxt[LIST_DEPTH-1] = shift[LIST_DEPTH-1] ? '0 : list_cls_r[LIST_DEPTH-1];
      list_fetched_nxt[LIST_DEPTH-1] = shift[LIST_DEPTH-1] ? 1'b0 : fetched_mid[LIST_DEPTH-1];

      count_mid = list_count_r - list_cnt_t'(started);
      if (arrive) begin
        list_cls_nxt[list_idx_t'(count_mid)] = i_deq.cls;
        list_fetched_nxt[list_idx_t'(count_mid)] = 1'b0;
      end
      list_count_nxt = count_mid + list_cnt_t'(arrive);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int index = 0; index < LIST_DEPTH; index++) begin
          list_cls_r[index] <= '0;
        end
        list_fetched_r <= '0;
        list_count_r   <= '0;
      end else begin
        list_cls_r     <= list_cls_nxt;
        list_fetched_r <= list_fetched_nxt;
        list_count_r   <= list_count_nxt;
      end
    end

    // Staged packet
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        staged_valid_r[port] <= 1'b0;
        staged_ready_r[port] <= 1'b0;
        staged_cls_r[port]   <= '0;
      end else begin
        if (stage) begin
          staged_valid_r[port] <= 1'b1;
          staged_ready_r[port] <= 1'b0;
          staged_cls_r[port]   <= cand_cls[port];
        end else if (i_take[port] || drop[port]) begin
          staged_valid_r[port] <= 1'b0;
          staged_ready_r[port] <= 1'b0;
        end else if (s1_here) begin
          staged_ready_r[port] <= 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (s1_here) begin
        staged_r[port] <= pend_packet;
      end
    end

    assign o_staged_valid[port] = staged_ready_r[port] && !drop[port];
    assign o_staged[port] = staged_r[port];

`ifndef SYNTHESIS
    // Pending count of the port, summed over its nodes
    list_cnt_t node_sum;

    always_comb begin
      node_sum = '0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        node_sum = node_sum +
            list_cnt_t'(distance(tail_r[port*NUM_CLASSES+cls], head_r[port*NUM_CLASSES+cls]));
      end
    end

    a_list_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) list_count_r == node_sum);

    a_list_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        arrive && !started |-> list_count_r < list_cnt_t'(LIST_DEPTH));

    a_started_fetched :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        started |-> |(started_pos & list_fetched_r));

    a_staged_in_list :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) staged_valid_r[port] |-> |staged_pos);

    a_take_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take[port] |-> o_staged_valid[port]);

    a_staged_unpaused :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_staged_valid[port] |-> !i_pause[port][o_staged[port].cls]);
`endif
  end

  // Staging, one port per cycle
  gtm_rr_arb #(
      .N(NUM_PORTS)
  ) u_stage_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (stage_req),
      .i_advance  (stage_fire),
      .o_valid    (stage_fire),
      .o_grant    (stage_grant),
      .o_grant_idx(stage_port)
  );

  // Read address of each port's candidate, chosen by the one-hot grant. The
  // fetch pointers are picked per port while the arbiter decides, which keeps
  // the wide pointer mux off the path through the arbiter.
  always_comb begin
    stage_raddr = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      cand_fetch[port] = fetch_r[node_of(port_t'(port), cand_cls[port])][PEND_IDX_W-1:0];
      if (stage_grant[port]) begin
        stage_raddr = stage_raddr | {node_of(port_t'(port), cand_cls[port]), cand_fetch[port]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_port_r  <= '0;
    end else begin
      s1_valid_r <= stage_fire;
      s1_port_r  <= stage_port;
    end
  end

  // Staged packet fields
  always_comb begin
    pend_packet.cls = pend_rdata.cls;
    pend_packet.qid = pend_rdata.qid;
    pend_packet.first_cell = pend_rdata.desc.first_cell;
    pend_packet.cells = cells_of(pend_rdata.desc.length);
    pend_packet.tail_bytes = pend_rdata.desc.length[CELL_BYTES_W-1:0];
    pend_packet.iport = pend_rdata.desc.iport;
    pend_packet.prio = pend_rdata.desc.prio;
    pend_packet.headroom = pend_rdata.desc.headroom;
    pend_packet.mcast = pend_rdata.desc.mcast;
    pend_packet.ecn = '{
        mark: pend_rdata.desc.mark && ecn_markable(
            pend_rdata.desc.ipv6, pend_rdata.desc.hdr_offset, pend_rdata.desc.length
        ),
        ipv6: pend_rdata.desc.ipv6,
        hdr_offset: pend_rdata.desc.hdr_offset
    };
  end

  // The port of a pending entry follows from its node
  logic unused_deq;

  assign unused_deq = ^pend_rdata.port;

`ifndef SYNTHESIS
  a_node_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_deq_valid |-> distance(
      tail_r[arrive_node], head_r[arrive_node]
  ) < pend_ptr_t'(PEND_PER_CLASS));

  node_t stage_node;

  assign stage_node = node_of(stage_port, cand_cls[stage_port]);

  a_stage_unfetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_fire |-> fetch_r[stage_node] != tail_r[stage_node]);

  a_stage_raddr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_fire |-> stage_raddr == {stage_node, fetch_r[stage_node][PEND_IDX_W-1:0]});

  a_started_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_started_valid |-> fetch_r[i_started_node] != head_r[i_started_node]);

  for (genvar node = 0; node < NUM_NODES; node++) begin : g_node_check
    a_pointer_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) distance(
        fetch_r[node], head_r[node]
    ) <= distance(
        tail_r[node], head_r[node]
    ) && distance(
        tail_r[node], head_r[node]
    ) <= pend_ptr_t'(PEND_PER_CLASS));
  end
`endif

endmodule
