// Cell fetch engine of the egress. Each port holds one packet being read, taken
// from the start gate when its previous packet has been read out, and we issue
// one cell read per cycle, round robin over the ports that have a packet and
// room in their beat FIFO. A port follows its chain at one cell every second
// cycle, because the next cell number arrives with the data, so the ports
// interleave. The read bank goes out one cycle ahead of the read.
module gtm_egress_fetch
  import gtm_pkg::*;
  import gtm_egress_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Staged packets from the start gate
    input  logic     [NUM_PORTS-1:0] i_staged_valid,
    input  egr_pkt_t [NUM_PORTS-1:0] i_staged,
    output logic     [NUM_PORTS-1:0] o_take,

    // Cancels and beat FIFO state from the beat arbiter
    input logic   [NUM_PORTS-1:0]                  i_cancel,
    input class_t [NUM_PORTS-1:0]                  i_cancel_cls,
    input logic   [NUM_PORTS-1:0][NUM_CLASSES-1:0] i_epoch,
    input logic   [NUM_PORTS-1:0]                  i_room,

    // Beat FIFO slot taken by a read
    output logic  o_reserve_valid,
    output port_t o_reserve_port,

    // Cell buffer reads
    output logic  o_rd_bank_nxt_valid,
    output bank_t o_rd_bank_nxt,
    output logic  o_rd_valid,
    output cell_t o_rd_cell,
    input  logic  i_rd_stall_nxt,
    input  cell_t i_rd_next,

    // Beat written with the read data
    output logic       o_wr_valid,
    output port_t      o_wr_port,
    output beat_tag_t  o_wr_tag,
    output beat_info_t o_wr_info,
    output ecn_mark_t  o_wr_mark
);

  // Packet being read on each port
  logic [NUM_PORTS-1:0] active_r;
  egr_pkt_t [NUM_PORTS-1:0] packet_r;
  pkt_cells_t [NUM_PORTS-1:0] cells_left_r;
  cell_t [NUM_PORTS-1:0] cell_r;
  logic [NUM_PORTS-1:0] first_r;

  // Chain state: a cell read last cycle, and its next cell arriving now
  logic [NUM_PORTS-1:0] wait_next_r;
  logic [NUM_PORTS-1:0] next_here_r;

  logic [NUM_PORTS-1:0] abort;
  logic [NUM_PORTS-1:0] req;
  logic [NUM_PORTS-1:0] grant;
  logic arb_valid;
  logic issue;
  port_t issue_port;
  cell_t issue_cell;
  logic issue_last;
  class_t issue_cls;

  // Read pipeline
  logic rd_valid_r;
  port_t rd_port_r;
  cell_t rd_cell_r;
  beat_tag_t rd_tag_r;
  beat_info_t rd_info_r;
  ecn_mark_t rd_mark_r;
  ecn_mark_t wr_mark_r;
  logic wr_valid_r;
  port_t wr_port_r;
  beat_tag_t wr_tag_r;
  beat_info_t wr_info_r;

  // Requests
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_req
    assign abort[port] = active_r[port] && i_cancel[port] &&
        i_cancel_cls[port] == packet_r[port].cls;
    // A packet cancelled in this cycle can still issue one read. Its beat
    // carries the old epoch and is dropped, and this keeps the cancel off the
    // path into the read arbiter.
    assign req[port] = active_r[port] && !wait_next_r[port] && i_room[port];
    assign o_take[port] = !active_r[port] && i_staged_valid[port];
  end

  gtm_rr_arb #(
      .N(NUM_PORTS)
  ) u_read_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (req),
      .i_advance  (issue),
      .o_valid    (arb_valid),
      .o_grant    (grant),
      .o_grant_idx(issue_port)
  );

  // A stall forbids the announcement, so the next cycle has no read and the
  // cell buffer's free engine takes the link port.
  assign issue = arb_valid && !i_rd_stall_nxt;
  assign issue_cls = packet_r[issue_port].cls;
  assign issue_cell = next_here_r[issue_port] ? i_rd_next : cell_r[issue_port];
  assign issue_last = cells_left_r[issue_port] == pkt_cells_t'(1);

  assign o_rd_bank_nxt_valid = issue;
  assign o_rd_bank_nxt = cell_bank(issue_cell);
  assign o_reserve_valid = issue;
  assign o_reserve_port = issue_port;

  // Per-port packet state
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic issued;

    assign issued = issue && grant[port];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_r[port] <= 1'b0;
        wait_next_r[port] <= 1'b0;
        next_here_r[port] <= 1'b0;
        cells_left_r[port] <= '0;
        first_r[port] <= 1'b0;
      end else begin
        wait_next_r[port] <= issued && !issue_last && !abort[port];
        next_here_r[port] <= wait_next_r[port] && !abort[port];

        if (o_take[port]) begin
          active_r[port] <= 1'b1;
          cells_left_r[port] <= i_staged[port].cells;
          first_r[port] <= 1'b1;
        end else if (abort[port] || (issued && issue_last)) begin
          active_r[port] <= 1'b0;
        end

        if (issued) begin
          cells_left_r[port] <= cells_left_r[port] - 1'b1;
          first_r[port] <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (o_take[port]) begin
        packet_r[port] <= i_staged[port];
        cell_r[port]   <= i_staged[port].first_cell;
      end else if (next_here_r[port] && !issued) begin
        cell_r[port] <= i_rd_next;
      end
    end
  end

  // Read and data stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      wr_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= issue;
      wr_valid_r <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_port_r <= issue_port;
    rd_cell_r <= issue_cell;
    rd_tag_r.first <= first_r[issue_port];
    rd_tag_r.cls <= issue_cls;
    rd_tag_r.epoch <= i_epoch[issue_port][issue_cls];
    rd_info_r.cell_num <= issue_cell;
    rd_info_r.last <= issue_last;
    rd_info_r.tail_bytes <= packet_r[issue_port].tail_bytes;
    rd_info_r.qid <= packet_r[issue_port].qid;
    rd_info_r.iport <= packet_r[issue_port].iport;
    rd_info_r.prio <= packet_r[issue_port].prio;
    rd_info_r.cells <= packet_r[issue_port].cells;
    rd_info_r.headroom <= packet_r[issue_port].headroom;
    rd_info_r.mcast <= packet_r[issue_port].mcast;
    rd_info_r.first_cell <= packet_r[issue_port].first_cell;
    rd_mark_r <= packet_r[issue_port].ecn;
    wr_port_r <= rd_port_r;
    wr_tag_r <= rd_tag_r;
    wr_info_r <= rd_info_r;
    wr_mark_r <= rd_mark_r;
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_cell  = rd_cell_r;
  assign o_wr_valid = wr_valid_r;
  assign o_wr_port  = wr_port_r;
  assign o_wr_tag   = wr_tag_r;
  assign o_wr_info  = wr_info_r;
  assign o_wr_mark  = wr_mark_r;

`ifndef SYNTHESIS
  // A read follows its announcement by one cycle and is never stalled
  a_read_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid |-> $past(
      o_rd_bank_nxt_valid
  ) && $past(
      o_rd_bank_nxt
  ) == cell_bank(
      o_rd_cell
  ));

  a_read_not_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid |-> !$past(i_rd_stall_nxt));

  a_issue_has_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> cells_left_r[issue_port] != '0);

  a_take_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |o_take |-> !issue || !o_take[issue_port]);

  a_one_chain_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      next_here_r
  ) && $onehot0(
      wait_next_r
  ));
`endif

endmodule
