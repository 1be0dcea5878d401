// Verdicts of the ingress. Admission answers in request order, one verdict per
// unicast packet and one per multicast copy. We turn that stream into one
// verdict per packet, in packet order, one request per cycle, and keep the
// admitted copies of a multicast packet in a FIFO that holds two full
// packets. The drain can then enqueue the copies of one packet while the
// verdicts of the next are gathered, so copies leave back to back.
module gtm_ingress_verdict
  import gtm_pkg::*;
  import gtm_ingress_pkg::*;
#(
    parameter bit MCAST_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Kind of each packet request, in order
    input logic i_req_push,
    input logic i_req_mcast,

    // Verdicts of admission, in request order
    input logic         i_adm_verdict_valid,
    input adm_verdict_t i_adm_verdict,

    // Multicast copies in request order
    input  logic  i_copy_valid,
    input  copy_t i_copy,
    output logic  o_copy_room,

    // Packet verdicts and admitted copies for the drain
    output logic         o_pkt_valid,
    output pkt_verdict_t o_pkt,
    input  logic         i_pkt_pop,
    output copy_admit_t  o_admit,
    input  logic         i_admit_pop,
    output logic         o_admit_empty,

    // A packet or copy dropped by its verdict or for an empty group, and a
    // headroom fault
    output logic o_drop,
    output logic o_headroom_fault
);

  localparam int COPY_DEPTH = MCAST_EN ? NUM_PORTS : 1;
  localparam int ADMIT_DEPTH = MCAST_EN ? 2 * NUM_PORTS : 1;
  localparam int VERDICT_DEPTH = PKT_DEPTH + (MCAST_EN ? COPY_DEPTH : 0);

  typedef logic [$clog2(VERDICT_DEPTH+1)-1:0] verdict_count_t;
  typedef logic [$clog2(COPY_DEPTH+1)-1:0] copy_count_t;
  typedef logic [$clog2(ADMIT_DEPTH+1)-1:0] admit_count_t;

  // Kind of each packet whose verdict is still to come
  logic       kind_full;
  logic       kind_empty;
  logic       kind_mcast;
  logic       kind_pop;
  pkt_count_t kind_count;

  gtm_fifo #(
      .DEPTH(PKT_DEPTH),
      .WIDTH(1)
  ) u_kind_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_req_push),
      .i_data (i_req_mcast && MCAST_EN),
      .o_full (kind_full),
      .i_pop  (kind_pop),
      .o_data (kind_mcast),
      .o_empty(kind_empty),
      .o_count(kind_count)
  );

  // Every outstanding unicast request has a kind entry, and every outstanding
  // copy an entry in the copy FIFO, so the verdict FIFO holds both and needs
  // no ready.
  logic           verdict_full;
  logic           verdict_empty;
  adm_verdict_t   verdict_head;
  logic           verdict_pop;
  verdict_count_t verdict_count;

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

  logic        copy_full;
  logic        copy_empty;
  copy_t       copy_head;
  logic        copy_pop;
  copy_count_t copy_count;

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

  // Gather: a unicast verdict passes on, and the copies of a multicast packet
  // are taken one per cycle until its last one.
  logic         admit_full;
  logic         admit_empty;
  logic         admit_push;
  copy_admit_t  admit_in;
  admit_count_t admit_count;
  logic         pkt_full;
  logic         pkt_empty;
  logic         pkt_push;
  pkt_verdict_t pkt_in;
  pkt_count_t   pkt_count;

  logic         take_unicast;
  logic         take_copy;
  logic         copy_admitted;
  logic         any_admitted_r;
  logic         headroom_r;
  copies_t      copies_r;

  assign take_unicast = !kind_empty && !kind_mcast && !verdict_empty;
  assign take_copy = !kind_empty && kind_mcast && !copy_empty && (copy_head.none || !verdict_empty)
      && !admit_full;
  assign copy_admitted = take_copy && !copy_head.none && adm_admitted(verdict_head.code);

  assign kind_pop = take_unicast || (take_copy && copy_head.last);
  assign verdict_pop = take_unicast || (take_copy && !copy_head.none);
  assign copy_pop = take_copy;
  assign admit_push = copy_admitted;
  assign admit_in = '{qid: copy_head.qid, mark: verdict_head.code == ADM_MARK};
  assign pkt_push = kind_pop;

  always_comb begin
    pkt_in = '{verdict: verdict_head, copies: copies_t'(1)};
    if (take_copy) begin
      pkt_in.verdict.code = any_admitted_r || copy_admitted ? ADM_ADMIT : ADM_DROP_DISABLED;
      pkt_in.verdict.headroom = any_admitted_r ? headroom_r : verdict_head.headroom;
      pkt_in.copies = copies_r + copies_t'(copy_admitted);
    end
  end

  // The headroom bit of every copy is that of the first admitted one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_admitted_r <= 1'b0;
      headroom_r <= 1'b0;
      copies_r <= '0;
    end else if (take_copy) begin
      if (copy_head.last) begin
        any_admitted_r <= 1'b0;
        copies_r <= '0;
      end else begin
        any_admitted_r <= any_admitted_r || copy_admitted;
        copies_r <= copies_r + copies_t'(copy_admitted);
        if (copy_admitted && !any_admitted_r) begin
          headroom_r <= verdict_head.headroom;
        end
      end
    end
  end

  gtm_fifo #(
      .DEPTH(ADMIT_DEPTH),
      .WIDTH($bits(copy_admit_t))
  ) u_admit_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (admit_push),
      .i_data (admit_in),
      .o_full (admit_full),
      .i_pop  (i_admit_pop),
      .o_data (o_admit),
      .o_empty(admit_empty),
      .o_count(admit_count)
  );

  // Never full: every entry is a packet whose sideband waits in the ingress.
  gtm_fifo #(
      .DEPTH(PKT_DEPTH),
      .WIDTH($bits(pkt_verdict_t))
  ) u_pkt_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (pkt_push),
      .i_data (pkt_in),
      .o_full (pkt_full),
      .i_pop  (i_pkt_pop),
      .o_data (o_pkt),
      .o_empty(pkt_empty),
      .o_count(pkt_count)
  );

  assign o_pkt_valid = !pkt_empty;
  assign o_admit_empty = admit_empty;

  assign o_drop = (verdict_pop && !adm_admitted(verdict_head.code)) || (take_copy && copy_head.none);
  assign o_headroom_fault = verdict_pop && verdict_head.code == ADM_DROP_HEADROOM;

  logic unused_inputs;

  assign unused_inputs = ^{kind_count, verdict_count, copy_count, admit_count, pkt_count};

`ifndef SYNTHESIS
  // Requests whose verdict has not come back, a multicast packet counted by
  // its copies
  logic [$clog2(VERDICT_DEPTH+2)-1:0] outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + $bits(outstanding_r)'(i_req_push && !(i_req_mcast && MCAST_EN)) +
          $bits(outstanding_r)'(i_copy_valid && !i_copy.none) -
          $bits(outstanding_r)'(i_adm_verdict_valid);
    end
  end

  a_verdict_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_adm_verdict_valid |-> outstanding_r != '0);

  a_verdict_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adm_verdict_valid |-> !verdict_full);

  a_kind_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_push |-> !kind_full);

  a_packet_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pkt_push |-> !pkt_full);

  a_copy_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_copy_valid |-> !copy_full);

  a_admit_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) admit_push |-> !admit_full);

  a_admit_pop_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_admit_pop |-> !admit_empty);

  a_copies_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pkt_push && take_copy |-> adm_admitted(pkt_in.verdict.code) == (pkt_in.copies != '0));

  if (!MCAST_EN) begin : g_no_mcast
    a_no_copies_without_unit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_copy_valid);
  end
`endif

endmodule
