// Receive side of the ingress. It takes the AXI4-Stream, checks every beat
// against the sideband of its packet and queues one admission request per
// well-formed header. Beats wait in a 16-beat FIFO, with the packet's sideband
// in a FIFO beside it, until the drain has its verdict. A beat that breaks the
// length or tkeep rules is replaced by a fault entry and the rest of its
// packet is discarded here.
module gtm_ingress_rx
  import gtm_pkg::*;
  import gtm_ingress_pkg::*;
#(
    parameter bit MCAST_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic i_init_done,

    // Ingress stream
    input  logic                i_s_tvalid,
    output logic                o_s_tready,
    input  data_t               i_s_tdata,
    input  keep_t               i_s_tkeep,
    input  logic                i_s_tlast,
    input  logic  [TUSER_W-1:0] i_s_tuser,

    // Admission requests, and the kind of each as it is queued
    output logic     o_adm_req_valid,
    output adm_req_t o_adm_req,
    input  logic     i_adm_req_ready,
    output logic     o_req_push,
    output logic     o_req_mcast,

    // Beats and packets waiting for the drain
    output logic       o_beat_valid,
    output beat_t      o_beat,
    input  logic       i_beat_pop,
    output pkt_info_t  o_info,
    input  logic       i_info_pop,
    output pkt_count_t o_info_count,

    // Malformed packets, and those among them with a bad header
    output logic o_malformed,
    output logic o_header_drop
);

  localparam int REQ_DEPTH = 2;
  localparam int FLOP_ARRAY_BITS = 4096;
  localparam int SLICE_W = FLOP_ARRAY_BITS / BEAT_DEPTH;
  localparam int DATA_SLICES = DATA_W / SLICE_W;
  localparam len_t MAX_LENGTH = len_t'(MTU_BYTES);

  typedef logic [$clog2(BEAT_DEPTH+1)-1:0] beat_count_t;
  typedef logic [$clog2(REQ_DEPTH+1)-1:0] req_count_t;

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

  logic                           beat_full;
  logic                           beat_empty;
  logic                           info_full;
  logic                           info_empty;
  logic                           req_full;
  logic                           req_empty;
  beat_count_t                    beat_count;
  req_count_t                     req_count;

  // Packet state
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
        o_s_tready = i_enable && !beat_full && !info_full && !req_full;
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

  // Malformed packets, counted where the fault is seen
  assign o_malformed = beat_fire && (first_beat ? bad_header || beat_fault : !discard_r && beat_fault);
  assign o_header_drop = beat_fire && first_beat && bad_header;
  assign o_req_push = req_push;
  assign o_req_mcast = sideband.mcast;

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
  assign o_beat = '{
          data: beat_data_head,
          first: beat_flags_head.first,
          last: beat_flags_head.last,
          fault: beat_flags_head.fault
      };
  assign o_beat_valid = !beat_empty;

  gtm_fifo #(
      .DEPTH(BEAT_DEPTH),
      .WIDTH($bits(beat_flags_t))
  ) u_beat_flags_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (beat_push),
      .i_data (beat_flags_in),
      .o_full (beat_full),
      .i_pop  (i_beat_pop),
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
        .i_pop  (i_beat_pop),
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
      .i_pop  (i_info_pop),
      .o_data (o_info),
      .o_empty(info_empty),
      .o_count(o_info_count)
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
      .i_pop  (o_adm_req_valid && i_adm_req_ready),
      .o_data (o_adm_req),
      .o_empty(req_empty),
      .o_count(req_count)
  );

  assign o_adm_req_valid = !req_empty;

  logic unused_inputs;

  assign unused_inputs = ^{MCAST_EN, beat_count, req_count, slice_full, slice_empty};

`ifndef SYNTHESIS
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

  a_beat_pop_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_pop |-> !beat_empty);

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_adm_req_valid && !i_adm_req_ready |=> o_adm_req_valid && $stable(
      o_adm_req
  ));

  a_ready_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s_tready |-> init_done_r);
`endif

endmodule
