// Ingress takes the AXI4-Stream, checks every beat against the sideband of its
// packet and asks admission once per packet. Beats wait in a 16-beat FIFO until
// their packet's verdict returns (verdicts come back in request order), and an
// admitted packet is then written one cell per cycle and enters the ordered
// enqueue stream with its last cell. A packet found malformed after it was
// admitted gives back its reservation and the cells already written. A
// multicast packet gets one verdict per copy. We gather them before its first
// beat, write it once if any copy is admitted, and enqueue the admitted copies
// one per cycle from its last cell on, holding the next packet meanwhile.
module gtm_ingress
  import gtm_pkg::*;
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

  localparam int BEAT_DEPTH = 16;
  localparam int PKT_DEPTH = BEAT_DEPTH;
  localparam int COPY_DEPTH = MCAST_EN ? NUM_PORTS : 1;
  localparam int VERDICT_DEPTH = PKT_DEPTH + (MCAST_EN ? COPY_DEPTH : 0);
  localparam int REQ_DEPTH = 2;
  localparam int ENQ_DEPTH = 2;
  localparam int DROP_PEND_W = 6;
  localparam int FLOP_ARRAY_BITS = 4096;
  localparam int SLICE_W = FLOP_ARRAY_BITS / BEAT_DEPTH;
  localparam int DATA_SLICES = DATA_W / SLICE_W;

  // Beat FIFO entry. A fault entry takes the place of the beat where a fault
  // was seen, ends the packet as malformed and carries no data.
  typedef struct packed {
    data_t data;
    logic  first;
    logic  last;
    logic  fault;
  } beat_t;

  typedef struct packed {
    logic                    mcast;
    qid_t                    qid;
    len_t                    length;
    port_t                   iport;
    prio_t                   prio;
    pkt_cells_t              cells;
    logic                    ipv6;
    logic [HDR_OFFSET_W-1:0] hdr_offset;
  } pkt_info_t;

  typedef logic [$clog2(BEAT_DEPTH+1)-1:0] beat_count_t;
  typedef logic [$clog2(PKT_DEPTH+1)-1:0] pkt_count_t;
  typedef logic [$clog2(REQ_DEPTH+1)-1:0] req_count_t;
  typedef logic [$clog2(ENQ_DEPTH+1)-1:0] enq_count_t;
  typedef logic [DROP_PEND_W-1:0] drop_pend_t;

  localparam len_t MAX_LENGTH = len_t'(MTU_BYTES);

  // tkeep of the last beat: the low (length mod 128) bytes, or all of them
  function automatic keep_t tail_keep(logic [CELL_BYTES_W-1:0] tail_bytes);
    keep_t all_bytes;
    all_bytes = '1;
    return tail_bytes == '0 ? all_bytes : ~(all_bytes << tail_bytes);
  endfunction

  logic init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= i_init_done;
    end
  end

  // FIFO status, declared ahead of the input side that reads it
  logic                           beat_full;
  logic                           beat_empty;
  logic                           info_full;
  logic                           info_empty;
  logic                           req_full;
  logic                           req_empty;
  logic                           verdict_full;
  logic                           verdict_empty;
  logic                           enq_full;
  logic                           enq_empty;
  beat_count_t                    beat_count;
  pkt_count_t                     info_count;
  logic        [$clog2(VERDICT_DEPTH+1)-1:0] verdict_count;
  req_count_t                     req_count;
  enq_count_t                     enq_count;

  // Input side: packet state
  logic                           in_packet_r;
  logic                           discard_r;
  pkt_cells_t                     beat_index_r;
  pkt_cells_t                     beats_r;
  logic        [CELL_BYTES_W-1:0] tail_bytes_r;

  sideband_t                      sideband;
  logic                           first_beat;
  logic                           bad_header;
  pkt_cells_t                     packet_beats;
  logic        [CELL_BYTES_W-1:0] packet_tail;
  pkt_cells_t                     beat_index;
  logic                           expect_last;
  keep_t                          keep_expected;
  logic                           beat_fault;
  logic                           beat_fire;
  logic                           beat_push;
  logic                           req_push;
  beat_t                          beat_in;
  adm_req_t                       req_in;
  pkt_info_t                      info_in;

  assign sideband = sideband_t'(i_s_tuser);
  assign first_beat = !in_packet_r;

  // Without the multicast unit the flag makes the packet malformed.
  assign bad_header = sideband.length == '0 || sideband.length > MAX_LENGTH
      || (sideband.mcast && !MCAST_EN);

  assign packet_beats = first_beat ? cells_of(sideband.length) : beats_r;
  assign packet_tail = first_beat ? sideband.length[CELL_BYTES_W-1:0] : tail_bytes_r;
  assign beat_index = first_beat ? pkt_cells_t'(1) : beat_index_r + 1'b1;
  assign expect_last = beat_index == packet_beats;
  assign keep_expected = expect_last ? tail_keep(packet_tail) : '1;
  assign beat_fault = i_s_tlast != expect_last || i_s_tkeep != keep_expected;

  // A started packet is always taken whole, so the enable gates only a start.
  always_comb begin
    o_s_tready = 1'b0;
    if (init_done_r) begin
      if (in_packet_r) begin
        o_s_tready = discard_r || !beat_full;
      end else begin
        o_s_tready = i_cfg.enable && !beat_full && !info_full && !req_full;
      end
    end
  end

  assign beat_fire = i_s_tvalid && o_s_tready;
  assign beat_push = beat_fire && (first_beat ? !bad_header : !discard_r);
  assign req_push = beat_fire && first_beat && !bad_header;

  assign beat_in = '{
          data: i_s_tdata,
          first: first_beat,
          last: i_s_tlast && !beat_fault,
          fault: beat_fault
      };

  assign req_in = '{
          qid: sideband.dest,
          iport: sideband.iport,
          prio: sideband.prio,
          cells: packet_beats,
          ecn_capable: sideband.ecn_capable,
          mcast: sideband.mcast,
          copy_first: 1'b1,
          copy_last: 1'b1
      };

  assign info_in = '{
          mcast: sideband.mcast,
          qid: sideband.dest,
          length: sideband.length,
          iport: sideband.iport,
          prio: sideband.prio,
          cells: packet_beats,
          ipv6: sideband.ipv6,
          hdr_offset: sideband.hdr_offset
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= 1'b0;
      discard_r <= 1'b0;
      beat_index_r <= '0;
      beats_r <= '0;
      tail_bytes_r <= '0;
    end else if (beat_fire) begin
      in_packet_r <= !i_s_tlast;
      if (first_beat) begin
        discard_r <= !i_s_tlast && (bad_header || beat_fault);
        beat_index_r <= beat_index;
        beats_r <= packet_beats;
        tail_bytes_r <= packet_tail;
      end else if (!discard_r) begin
        discard_r <= !i_s_tlast && beat_fault;
        beat_index_r <= beat_index;
      end else if (i_s_tlast) begin
        discard_r <= 1'b0;
      end
    end
  end

  // Malformed packets: counted where the fault is seen
  logic malformed;
  logic header_drop;

  assign malformed = beat_fire && (first_beat ? bad_header || beat_fault : !discard_r && beat_fault);
  assign header_drop = beat_fire && first_beat && bad_header;

  // Queues between the input side and the drain
  beat_t        beat_head;
  pkt_info_t    info_head;
  adm_verdict_t verdict_head;
  logic         beat_pop;
  logic         info_pop;
  logic         verdict_pop;
  logic         req_pop;

  // Beat FIFO: the flags hold the count, and the data is split into slices
  // that each stay within the flop array limit of the library.
  typedef struct packed {
    logic first;
    logic last;
    logic fault;
  } beat_flags_t;

  beat_flags_t beat_flags_in;
  beat_flags_t beat_flags_head;
  data_t       beat_data_head;

  assign beat_flags_in = '{first: beat_in.first, last: beat_in.last, fault: beat_in.fault};
  assign beat_head = '{
          data: beat_data_head,
          first: beat_flags_head.first,
          last: beat_flags_head.last,
          fault: beat_flags_head.fault
      };

  gtm_fifo #(
      .DEPTH(BEAT_DEPTH),
      .WIDTH($bits(beat_flags_t))
  ) u_beat_flags_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (beat_push),
      .i_data (beat_flags_in),
      .o_full (beat_full),
      .i_pop  (beat_pop),
      .o_data (beat_flags_head),
      .o_empty(beat_empty),
      .o_count(beat_count)
  );

  logic        [DATA_SLICES-1:0] slice_full;
  logic        [DATA_SLICES-1:0] slice_empty;
  beat_count_t                   unused_slice_count[DATA_SLICES];

  for (genvar slice = 0; slice < DATA_SLICES; slice++) begin : g_data_slice
    gtm_fifo #(
        .DEPTH(BEAT_DEPTH),
        .WIDTH(SLICE_W)
    ) u_beat_data_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (beat_push),
        .i_data (beat_in.data[slice*SLICE_W+:SLICE_W]),
        .o_full (slice_full[slice]),
        .i_pop  (beat_pop),
        .o_data (beat_data_head[slice*SLICE_W+:SLICE_W]),
        .o_empty(slice_empty[slice]),
        .o_count(unused_slice_count[slice])
    );
  end

  gtm_fifo #(
      .DEPTH(PKT_DEPTH),
      .WIDTH($bits(pkt_info_t))
  ) u_info_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (req_push),
      .i_data (info_in),
      .o_full (info_full),
      .i_pop  (info_pop),
      .o_data (info_head),
      .o_empty(info_empty),
      .o_count(info_count)
  );

  gtm_fifo #(
      .DEPTH(REQ_DEPTH),
      .WIDTH($bits(adm_req_t))
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (req_push),
      .i_data (req_in),
      .o_full (req_full),
      .i_pop  (req_pop),
      .o_data (o_adm_req),
      .o_empty(req_empty),
      .o_count(req_count)
  );

  assign o_adm_req_valid = !req_empty;
  assign req_pop = o_adm_req_valid && i_adm_req_ready;

  // Every outstanding unicast request has a packet start in the beat FIFO,
  // and every outstanding copy an entry in the copy FIFO, so the verdict
  // FIFO holds both and needs no ready.
  gtm_fifo #(
      .DEPTH(VERDICT_DEPTH),
      .WIDTH($bits(adm_verdict_t))
  ) u_verdict_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_adm_verdict_valid),
      .i_data (i_adm_verdict),
      .o_full (verdict_full),
      .i_pop  (verdict_pop),
      .o_data (verdict_head),
      .o_empty(verdict_empty),
      .o_count(verdict_count)
  );

  // Copies of multicast packets as requested, and the admitted copies of the
  // packet at the head
  typedef struct packed {
    qid_t qid;
    logic mark;
  } copy_admit_t;

  typedef logic [$clog2(COPY_DEPTH+1)-1:0] copy_count_t;
  typedef logic [$clog2(NUM_PORTS+1)-1:0] admit_count_t;

  logic         copy_full;
  logic         copy_empty;
  copy_t        copy_head;
  logic         copy_pop;
  copy_count_t  copy_count;
  logic         admit_full;
  logic         admit_empty;
  copy_admit_t  admit_in;
  copy_admit_t  admit_head;
  logic         admit_push;
  logic         admit_pop;
  admit_count_t admit_count;

  gtm_fifo #(
      .DEPTH(COPY_DEPTH),
      .WIDTH($bits(copy_t))
  ) u_copy_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_copy_valid),
      .i_data (i_copy),
      .o_full (copy_full),
      .i_pop  (copy_pop),
      .o_data (copy_head),
      .o_empty(copy_empty),
      .o_count(copy_count)
  );

  assign o_copy_room = !copy_full;

  gtm_fifo #(
      .DEPTH(NUM_PORTS),
      .WIDTH($bits(copy_admit_t))
  ) u_admit_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (admit_push),
      .i_data (admit_in),
      .o_full (admit_full),
      .i_pop  (admit_pop),
      .o_data (admit_head),
      .o_empty(admit_empty),
      .o_count(admit_count)
  );

  // Drain: the packet at the head of the beat FIFO
  logic         code_admitted_r;
  adm_verdict_t verdict_r;
  cell_t        first_cell_r;
  pkt_cells_t   written_r;
  logic         gathered_r;
  logic         any_admitted_r;
  logic         copy_headroom_r;
  logic         replicate_r;
  desc_t        replicate_desc_r;
  logic         unwind_r;
  rel_t         unwind_rel_r;
  rel_t         unwind_rel;

  logic         hold;
  logic         head_mcast;
  logic         gather;
  logic         gather_verdict;
  logic         gather_admit;
  logic         last_copy;
  adm_verdict_t packet_verdict;
  logic         head_valid;
  adm_verdict_t head_verdict;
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
  logic         enq_push;
  enq_t         enq_in;
  desc_t        desc;
  cell_t        packet_first_cell;
  rel_t         fault_rel;

  // The head is held while the copies of the last packet are enqueued or
  // released, because they still use the admitted-copy FIFO.
  assign hold = replicate_r || unwind_r;
  assign head_mcast = MCAST_EN && info_head.mcast;
  assign last_copy = admit_count == admit_count_t'(1);

  // Verdicts of a multicast packet are gathered one per cycle before its
  // first beat leaves the FIFO.
  assign gather = !hold && !beat_empty && beat_head.first && head_mcast && !gathered_r
      && !copy_empty && (copy_head.none || !verdict_empty);
  assign gather_verdict = gather && !copy_head.none;
  assign gather_admit = gather_verdict && adm_admitted(verdict_head.code);
  assign copy_pop = gather;
  assign admit_push = gather_admit;
  assign admit_in = '{qid: copy_head.qid, mark: verdict_head.code == ADM_MARK};

  always_comb begin
    packet_verdict = verdict_head;
    if (head_mcast) begin
      packet_verdict.code = any_admitted_r ? ADM_ADMIT : ADM_DROP_DISABLED;
      packet_verdict.headroom = copy_headroom_r;
    end
  end

  assign head_valid = !hold && !beat_empty
      && (!beat_head.first || (head_mcast ? gathered_r : !verdict_empty));
  assign head_verdict = beat_head.first ? packet_verdict : verdict_r;
  assign head_admitted = beat_head.first ? adm_admitted(packet_verdict.code) : code_admitted_r;

  // A barrier takes the enqueue slot first, and the last cell waits a cycle.
  assign enq_room = !enq_full && !i_barrier_valid;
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

  assign verdict_pop = (beat_pop && beat_head.first && !head_mcast) || gather_verdict;
  assign info_pop = beat_pop && (beat_head.last || beat_head.fault);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_admitted_r <= 1'b0;
      verdict_r <= '{code: ADM_DROP_DISABLED, headroom: 1'b0};
      first_cell_r <= '0;
      written_r <= '0;
      gathered_r <= 1'b0;
      any_admitted_r <= 1'b0;
      copy_headroom_r <= 1'b0;
    end else begin
      if (beat_pop && beat_head.first) begin
        code_admitted_r <= head_admitted;
        verdict_r <= head_verdict;
        gathered_r <= 1'b0;
        any_admitted_r <= 1'b0;
      end
      if (gather) begin
        gathered_r <= copy_head.last;
      end
      if (gather_admit) begin
        any_admitted_r  <= 1'b1;
        copy_headroom_r <= verdict_head.headroom;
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
  assign o_issue = '{first_cell: packet_first_cell, copies: copies_t'(admit_count)};

  // Ordered enqueue stream. The copies after the first follow one per cycle,
  // and barriers wait for them so a packet's copies stay together.
  assign packet_enq = cw_fire && beat_head.last;
  assign replicate_push = replicate_r && !enq_full;
  assign barrier_push = i_barrier_valid && !enq_full && !replicate_r;
  assign enq_push = packet_enq || replicate_push || barrier_push;
  assign o_barrier_ready = !enq_full && !replicate_r;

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
    end else begin
      if ((replicate_push || unwind_release) && last_copy) begin
        replicate_r <= 1'b0;
        unwind_r <= 1'b0;
      end
      if (packet_enq && head_mcast && !last_copy) begin
        replicate_r <= 1'b1;
      end
      if (fault_release && head_mcast && !last_copy) begin
        unwind_r <= 1'b1;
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
  // dropped on the input side, and the two sources share one pulse through a
  // small count. An empty group counts as one dropped packet.
  logic       verdict_drop;
  logic       fault_drop;
  drop_pend_t drop_pend_r;
  drop_pend_t drop_pend_sum;
  events_t    events_r;

  assign verdict_drop = (verdict_pop && !adm_admitted(verdict_head.code)) || (gather && copy_head.none);
  assign fault_drop = fault_release;
  assign drop_pend_sum = drop_pend_r + drop_pend_t'(header_drop)
      + drop_pend_t'(verdict_drop || fault_drop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_pend_r <= '0;
      events_r <= '0;
    end else begin
      drop_pend_r <= drop_pend_sum - drop_pend_t'(drop_pend_sum != '0);
      events_r.drop <= drop_pend_sum != '0;
      events_r.len_error <= malformed;
      events_r.headroom_fault <= verdict_pop && verdict_head.code == ADM_DROP_HEADROOM;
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
    beat_count,
    info_count,
    verdict_count,
    req_count,
    enq_count,
    info_empty,
    slice_full,
    slice_empty,
    copy_count,
    admit_full,
    admit_empty
  };

`ifndef SYNTHESIS
  // Requests whose verdict has not come back, a multicast packet counted by
  // its copies
  logic [$clog2(VERDICT_DEPTH+2)-1:0] outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + $bits(outstanding_r)'(req_pop && !o_adm_req.mcast) +
          $bits(outstanding_r)'(i_copy_valid && !i_copy.none) -
          $bits(outstanding_r)'(i_adm_verdict_valid);
    end
  end

  a_verdict_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_adm_verdict_valid |-> outstanding_r != '0);

  a_verdict_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adm_verdict_valid |-> !verdict_full);

  a_beat_slices_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slice_empty == {DATA_SLICES{beat_empty}} && slice_full == {DATA_SLICES{beat_full}});

  a_beat_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_push |-> !beat_full);

  a_discard_inside_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !in_packet_r |-> !discard_r);

  a_request_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_push |-> !req_full && !info_full);

  a_packet_info_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !beat_empty |-> !info_empty);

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
  a_copy_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_copy_valid |-> !copy_full);

  a_admit_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) admit_push |-> !admit_full);

  a_copies_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold || (o_issue_valid || fault_release) && head_mcast |-> !admit_empty);

  a_copies_used_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_pop && beat_head.first && head_mcast && !head_admitted |-> admit_empty);

  if (!MCAST_EN) begin : g_no_mcast
    a_no_copies_without_unit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_copy_valid);
  end

  a_drop_pending_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_pend_r < drop_pend_t'(PKT_DEPTH + 4));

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

  a_ready_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s_tready |-> init_done_r);
`endif

endmodule
