// Ingress: the receive side checks and queues the beats, the verdict side
// turns admission's answers into one verdict per packet, and the drain here
// writes each admitted packet one cell per cycle and puts it into the ordered
// enqueue stream with its last cell. A multicast packet is written once, and
// its admitted copies follow one per cycle. A packet found malformed after it
// was admitted gives back its reservation and the cells already written.
module gtm_ingress
  import gtm_pkg::*;
  import gtm_ingress_pkg::*;
#(
    parameter bit MCAST_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_init_done,

    // Ingress stream
    input  logic                i_s_tvalid,
    output logic                o_s_tready,
    input  data_t               i_s_tdata,
    input  keep_t               i_s_tkeep,
    input  logic                i_s_tlast,
    input  logic  [TUSER_W-1:0] i_s_tuser,

    // Admission request and in-order verdict
    output logic         o_adm_req_valid,
    output adm_req_t     o_adm_req,
    input  logic         i_adm_req_ready,
    input  logic         i_adm_verdict_valid,
    input  adm_verdict_t i_adm_verdict,

    // Multicast copies in request order, and copies issued per packet
    input  logic        i_copy_valid,
    input  copy_t       i_copy,
    output logic        o_copy_room,
    output logic        o_issue_valid,
    output copy_issue_t o_issue,
    input  logic        i_issue_ready,

    // Cell writes; the cell number comes back in the accepting cycle
    output logic     o_cw_valid,
    output cell_wr_t o_cw,
    input  logic     i_cw_ready,
    input  cell_t    i_cw_cell,

    // Malformed packet: chain return and reservation release
    output logic   o_chain_valid,
    output chain_t o_chain,
    input  logic   i_chain_ready,
    output logic   o_rel_valid,
    output rel_t   o_rel,
    input  logic   i_rel_ready,

    // Command barriers merged into the ordered stream
    input  logic i_barrier_valid,
    input  enq_t i_barrier,
    output logic o_barrier_ready,

    // Ordered enqueue stream
    output logic o_enq_valid,
    output enq_t o_enq,
    input  logic i_enq_ready,

    output events_t o_events
);

  localparam int ENQ_DEPTH = 2;
  localparam int DROP_PEND_W = 6;

  typedef logic [$clog2(ENQ_DEPTH+1)-1:0] enq_count_t;
  typedef logic [DROP_PEND_W-1:0] drop_pend_t;

  localparam drop_pend_t DROP_PEND_LIMIT = 16;

  // Receive side
  logic       req_push;
  logic       req_mcast;
  logic       beat_valid;
  beat_t      beat_head;
  logic       beat_pop;
  pkt_info_t  info_head;
  logic       info_pop;
  pkt_count_t info_count;
  logic       malformed;
  logic       header_drop;
  logic       start_hold;

  gtm_ingress_rx #(
      .MCAST_EN(MCAST_EN)
  ) u_rx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (i_cfg.enable && !start_hold),
      .i_init_done    (i_init_done),
      .i_s_tvalid     (i_s_tvalid),
      .o_s_tready     (o_s_tready),
      .i_s_tdata      (i_s_tdata),
      .i_s_tkeep      (i_s_tkeep),
      .i_s_tlast      (i_s_tlast),
      .i_s_tuser      (i_s_tuser),
      .o_adm_req_valid(o_adm_req_valid),
      .o_adm_req      (o_adm_req),
      .i_adm_req_ready(i_adm_req_ready),
      .o_req_push     (req_push),
      .o_req_mcast    (req_mcast),
      .o_beat_valid   (beat_valid),
      .o_beat         (beat_head),
      .i_beat_pop     (beat_pop),
      .o_info         (info_head),
      .i_info_pop     (info_pop),
      .o_info_count   (info_count),
      .o_malformed    (malformed),
      .o_header_drop  (header_drop)
  );

  // Packet verdicts and admitted copies
  logic         pkt_valid;
  pkt_verdict_t pkt_head;
  logic         pkt_pop;
  copy_admit_t  admit_head;
  logic         admit_pop;
  logic         admit_empty;
  logic         verdict_drop;
  logic         headroom_fault;

  gtm_ingress_verdict #(
      .MCAST_EN(MCAST_EN)
  ) u_verdict (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_req_push         (req_push),
      .i_req_mcast        (req_mcast),
      .i_adm_verdict_valid(i_adm_verdict_valid),
      .i_adm_verdict      (i_adm_verdict),
      .i_copy_valid       (i_copy_valid),
      .i_copy             (i_copy),
      .o_copy_room        (o_copy_room),
      .o_pkt_valid        (pkt_valid),
      .o_pkt              (pkt_head),
      .i_pkt_pop          (pkt_pop),
      .o_admit            (admit_head),
      .i_admit_pop        (admit_pop),
      .o_admit_empty      (admit_empty),
      .o_drop             (verdict_drop),
      .o_headroom_fault   (headroom_fault)
  );

  logic enq_full;
  logic enq_empty;
  enq_count_t enq_count;

  // Drain: the packet at the head of the beat FIFO
  logic         code_admitted_r;
  adm_verdict_t verdict_r;
  copies_t      copies_r;
  cell_t        first_cell_r;
  pkt_cells_t   written_r;
  logic         replicate_r;
  desc_t        replicate_desc_r;
  logic         unwind_r;
  rel_t         unwind_rel_r;
  copies_t      copies_left_r;
  rel_t         unwind_rel;

  logic         hold;
  logic         head_mcast;
  logic         head_end;
  logic         last_copy;
  logic         head_valid;
  adm_verdict_t head_verdict;
  copies_t      head_copies;
  logic         head_admitted;
  logic         enq_room;
  logic         issue_room;
  logic         cw_fire;
  logic         fault_release;
  logic         fault_room;
  logic         unwind_release;
  logic         packet_enq;
  logic         replicate_push;
  logic         barrier_push;
  logic         barrier_armed_r;
  pkt_count_t   barrier_ahead_r;
  logic         barrier_go;
  logic         enq_push;
  enq_t         enq_in;
  desc_t        desc;
  cell_t        packet_first_cell;
  rel_t         fault_rel;

  // While the copies of the last packet are enqueued or released, they still
  // use the head of the admitted-copy FIFO, so the next admitted packet may
  // write its cells but holds its last cell and any fault entry.
  assign hold = replicate_r || unwind_r;
  assign head_mcast = MCAST_EN && info_head.mcast;
  assign head_end = beat_head.last || beat_head.fault;

  assign head_verdict = beat_head.first ? pkt_head.verdict : verdict_r;
  assign head_copies = beat_head.first ? pkt_head.copies : copies_r;
  assign head_admitted = beat_head.first ? adm_admitted(pkt_head.verdict.code) : code_admitted_r;
  assign head_valid = beat_valid && (!beat_head.first || pkt_valid)
      && !(hold && head_end && head_admitted);
  assign last_copy = hold ? copies_left_r == copies_t'(1) : head_copies == copies_t'(1);

  // A barrier waits for the packets whose first beat came before it, then
  // takes the enqueue slot first, and the last cell waits a cycle.
  assign enq_room = !enq_full && !barrier_go;
  assign issue_room = !head_mcast || i_issue_ready;
  assign fault_room = !o_rel_valid && !o_chain_valid;

  assign o_cw_valid = head_valid && head_admitted && !beat_head.fault
      && (!beat_head.last || (enq_room && issue_room));
  assign o_cw = '{data: beat_head.data, first: beat_head.first, last: beat_head.last};
  assign cw_fire = o_cw_valid && i_cw_ready;

  assign fault_release = head_valid && beat_head.fault && head_admitted && fault_room;
  assign unwind_release = unwind_r && !o_rel_valid;

  always_comb begin
    beat_pop = 1'b0;
    if (head_valid) begin
      if (!head_admitted) begin
        beat_pop = 1'b1;
      end else if (beat_head.fault) begin
        beat_pop = fault_room;
      end else begin
        beat_pop = cw_fire;
      end
    end
  end

  assign pkt_pop = beat_pop && beat_head.first;
  assign info_pop = beat_pop && head_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_admitted_r <= 1'b0;
      verdict_r <= '{code: ADM_DROP_DISABLED, headroom: 1'b0};
      copies_r <= '0;
      first_cell_r <= '0;
      written_r <= '0;
    end else begin
      if (pkt_pop) begin
        code_admitted_r <= head_admitted;
        verdict_r <= head_verdict;
        copies_r <= head_copies;
      end
      if (cw_fire) begin
        if (beat_head.first) begin
          first_cell_r <= i_cw_cell;
          written_r <= pkt_cells_t'(1);
        end else begin
          written_r <= written_r + 1'b1;
        end
      end
    end
  end

  // Descriptor of a completed packet, or of its first admitted copy
  assign packet_first_cell = beat_head.first ? i_cw_cell : first_cell_r;

  assign desc = '{
          first_cell: packet_first_cell,
          length: info_head.length,
          iport: info_head.iport,
          prio: info_head.prio,
          headroom: head_verdict.headroom,
          mark: head_mcast ? admit_head.mark : head_verdict.code == ADM_MARK,
          mcast: head_mcast,
          ipv6: info_head.ipv6,
          hdr_offset: info_head.hdr_offset
      };

  // Copies issued, known when the last cell is written
  assign o_issue_valid = packet_enq && head_mcast;
  assign o_issue = '{first_cell: packet_first_cell, copies: head_copies};

  // Ordered enqueue stream. The copies after the first follow one per cycle,
  // and barriers wait for them so a packet's copies stay together.
  assign packet_enq = cw_fire && beat_head.last;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      barrier_armed_r <= 1'b0;
      barrier_ahead_r <= '0;
    end else if (barrier_push) begin
      barrier_armed_r <= 1'b0;
    end else if (i_barrier_valid && !barrier_armed_r) begin
      barrier_armed_r <= 1'b1;
      barrier_ahead_r <= info_count - pkt_count_t'(info_pop);
    end else if (barrier_armed_r && info_pop && barrier_ahead_r != '0) begin
      barrier_ahead_r <= barrier_ahead_r - 1'b1;
    end
  end

  assign barrier_go = barrier_armed_r && barrier_ahead_r == '0;
  assign replicate_push = replicate_r && !enq_full;
  assign barrier_push = barrier_go && !enq_full && !replicate_r;
  assign enq_push = packet_enq || replicate_push || barrier_push;
  assign o_barrier_ready = barrier_push;

  always_comb begin
    enq_in = i_barrier;
    if (packet_enq) begin
      enq_in = '{
          op: ENQ_PACKET,
          qid: head_mcast ? admit_head.qid : info_head.qid,
          desc: desc,
          port: '0,
          cls: '0,
          tag: '0
      };
    end else if (replicate_push) begin
      enq_in = '{op: ENQ_PACKET, qid: admit_head.qid, desc: replicate_desc_r, port: '0, cls: '0, tag: '0};
      enq_in.desc.mark = admit_head.mark;
    end
  end

  gtm_fifo #(
      .DEPTH(ENQ_DEPTH),
      .WIDTH($bits(enq_t))
  ) u_enq_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (enq_push),
      .i_data (enq_in),
      .o_full (enq_full),
      .i_pop  (o_enq_valid && i_enq_ready),
      .o_data (o_enq),
      .o_empty(enq_empty),
      .o_count(enq_count)
  );

  assign o_enq_valid = !enq_empty;

  // Release of a malformed packet that was admitted, one per admitted copy
  // of a multicast packet, the last with the shared share
  assign fault_rel = '{
          qid: head_mcast ? admit_head.qid : info_head.qid,
          iport: info_head.iport,
          prio: info_head.prio,
          cells: info_head.cells,
          headroom: head_verdict.headroom,
          rel_queue: 1'b1,
          rel_shared: !head_mcast || last_copy
      };

  always_comb begin
    unwind_rel = unwind_rel_r;
    unwind_rel.qid = admit_head.qid;
    unwind_rel.rel_shared = last_copy;
  end

  assign admit_pop = (packet_enq && head_mcast) || replicate_push
      || (fault_release && head_mcast) || unwind_release;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replicate_r <= 1'b0;
      unwind_r <= 1'b0;
      copies_left_r <= '0;
    end else begin
      if (replicate_push || unwind_release) begin
        copies_left_r <= copies_left_r - 1'b1;
        if (last_copy) begin
          replicate_r <= 1'b0;
          unwind_r <= 1'b0;
        end
      end
      if ((packet_enq || fault_release) && head_mcast) begin
        copies_left_r <= head_copies - 1'b1;
        replicate_r <= packet_enq && !last_copy;
        unwind_r <= fault_release && !last_copy;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (packet_enq) begin
      replicate_desc_r <= desc;
    end
    if (fault_release) begin
      unwind_rel_r <= fault_rel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rel_valid   <= 1'b0;
      o_chain_valid <= 1'b0;
    end else begin
      if (o_rel_valid && i_rel_ready) begin
        o_rel_valid <= 1'b0;
      end
      if (o_chain_valid && i_chain_ready) begin
        o_chain_valid <= 1'b0;
      end
      if (fault_release || unwind_release) begin
        o_rel_valid <= 1'b1;
      end
      if (fault_release) begin
        o_chain_valid <= !beat_head.first;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fault_release) begin
      o_rel   <= fault_rel;
      o_chain <= '{first_cell: first_cell_r, cells: written_r};
    end else if (unwind_release) begin
      o_rel <= unwind_rel;
    end
  end

  // Events. A packet or copy is dropped once, at its verdict if admission
  // dropped it, else at its fault entry. Packets with a bad header are
  // dropped on the input side, and the three sources share one pulse through
  // a small count. An empty group counts as one dropped packet. New packets
  // wait while the count is high, so that it cannot overflow.
  drop_pend_t drop_pend_r;
  drop_pend_t drop_pend_sum;
  events_t    events_r;

  assign drop_pend_sum = drop_pend_r + drop_pend_t'(header_drop) + drop_pend_t'(verdict_drop)
      + drop_pend_t'(fault_release);
  assign start_hold = drop_pend_r >= DROP_PEND_LIMIT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_pend_r <= '0;
      events_r <= '0;
    end else begin
      drop_pend_r <= drop_pend_sum - drop_pend_t'(drop_pend_sum != '0);
      events_r.drop <= drop_pend_sum != '0;
      events_r.len_error <= malformed;
      events_r.headroom_fault <= headroom_fault;
    end
  end

  assign o_events = events_r;
  logic unused_inputs;

  assign unused_inputs = ^{
    i_cfg.port,
    i_cfg.node,
    i_cfg.prio,
    i_cfg.pool_size,
    i_cfg.alpha,
    MCAST_EN,
    enq_count
  };

`ifndef SYNTHESIS
  a_enqueue_whole_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      packet_enq |-> beat_head.last && !beat_head.fault && head_admitted);

  a_write_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cw_valid |-> head_admitted && !beat_head.fault);

  a_one_enqueue_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({packet_enq, replicate_push, barrier_push}));

  // Multicast copies
  a_copies_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold || (o_issue_valid || fault_release) && head_mcast |-> !admit_empty);

  a_copies_of_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_issue_valid |-> head_copies != '0);

  a_copies_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold |-> copies_left_r != '0);

  a_barrier_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_barrier_valid && !o_barrier_ready |=> i_barrier_valid && $stable(
      i_barrier
  ));

  a_barrier_armed_while_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) barrier_armed_r |-> i_barrier_valid);

  a_drop_pending_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_pend_r < DROP_PEND_LIMIT + drop_pend_t'(PKT_DEPTH + 4));

  a_written_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(written_r) <= MTU_CELLS);

  // Output handshakes hold until taken
  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_adm_req_valid && !i_adm_req_ready |=> o_adm_req_valid && $stable(
      o_adm_req
  ));

  a_release_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid && !i_rel_ready |=> o_rel_valid && $stable(
      o_rel
  ));

  a_chain_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chain_valid && !i_chain_ready |=> o_chain_valid && $stable(
      o_chain
  ));

  a_enq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_enq_valid && !i_enq_ready |=> o_enq_valid && $stable(
      o_enq
  ));
`endif

endmodule
