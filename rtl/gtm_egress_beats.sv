// Beat FIFOs of the egress ports and the beat arbiter. Every port has eight
// beats in one shared RAM, and a slot is reserved when its cell read is issued.
// In each cycle we pick one port round robin among those whose ready was high
// and read its head beat, which goes out in the next cycle. A first beat of a
// paused class is never sent: its packet is cancelled by flipping the class's
// epoch, which turns the beats of that class on the port into dead beats that
// are popped without being sent.
module gtm_egress_beats
  import gtm_pkg::*;
  import gtm_egress_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] i_pause,

    // No beat leaves while retired multicast packets back up
    input logic i_hold,

    // Slots reserved by cell reads, and the room left
    input  logic                  i_reserve_valid,
    input  port_t                 i_reserve_port,
    output logic  [NUM_PORTS-1:0] o_room,

    // Beats written with the read data
    input logic       i_wr_valid,
    input port_t      i_wr_port,
    input beat_tag_t  i_wr_tag,
    input beat_info_t i_wr_info,
    input data_t      i_wr_data,

    // Cancels, and the epoch of every (port, class)
    output logic   [NUM_PORTS-1:0]                  o_cancel,
    output class_t [NUM_PORTS-1:0]                  o_cancel_cls,
    output logic   [NUM_PORTS-1:0][NUM_CLASSES-1:0] o_epoch,

    // First beats that left
    output logic  o_started_valid,
    output node_t o_started_node,

    // Egress stream
    output logic                  o_m_tvalid,
    output port_t                 o_m_tdest,
    output data_t                 o_m_tdata,
    output keep_t                 o_m_tkeep,
    output logic                  o_m_tlast,
    input  logic  [NUM_PORTS-1:0] i_m_tready,

    // Cells freed and accounting released as beats leave
    output logic  o_free_valid,
    output cell_t o_free_cell,
    output logic  o_rel_valid,
    output rel_t  o_rel,

    // Multicast copies done, whose cells the reference counts free
    output logic       o_done_valid,
    output copy_done_t o_done
);

  localparam int NUM_SLOTS = NUM_PORTS * BEAT_FIFO_DEPTH;

  typedef logic [BEAT_PTR_W-1:0] beat_ptr_t;
  typedef logic [BEAT_CNT_W-1:0] beat_cnt_t;
  typedef logic [BEAT_SLOT_W-1:0] beat_slot_t;

  typedef struct packed {
    beat_info_t info;
    data_t      data;
  } beat_t;

  function automatic keep_t keep_of(tail_bytes_t tail_bytes);
    keep_t keep;
    for (int index = 0; index < KEEP_W; index++) begin
      keep[index] = tail_bytes == '0 || tail_bytes_t'(index) < tail_bytes;
    end
    return keep;
  endfunction

  // FIFO pointers, reservations and tags
  beat_ptr_t [NUM_PORTS-1:0] rd_ptr_r;
  beat_ptr_t [NUM_PORTS-1:0] wr_ptr_r;
  beat_cnt_t [NUM_PORTS-1:0] reserved_r;
  logic [NUM_SLOTS-1:0] slot_valid_r;
  beat_tag_t slot_tag_r[NUM_SLOTS];
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] epoch_r;

  // Head of each FIFO
  logic [NUM_PORTS-1:0] head_valid;
  beat_tag_t [NUM_PORTS-1:0] head_tag;
  logic [NUM_PORTS-1:0] head_dead;
  logic [NUM_PORTS-1:0] head_held;
  logic [NUM_PORTS-1:0] req;
  logic [NUM_PORTS-1:0] grant;
  logic [NUM_PORTS-1:0] pop;
  logic send;
  port_t send_port;

  // Output stage
  logic out_valid_r;
  port_t out_port_r;
  logic started_valid_r;
  node_t started_node_r;
  beat_t out_beat;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_head
    beat_slot_t head_slot;

    assign head_slot = {port_t'(port), rd_ptr_r[port]};
    assign head_valid[port] = slot_valid_r[head_slot];
    assign head_tag[port] = slot_tag_r[head_slot];
    assign head_dead[port] = head_valid[port] &&
        head_tag[port].epoch != epoch_r[port][head_tag[port].cls];
    assign head_held[port] = head_tag[port].first && i_pause[port][head_tag[port].cls];

    assign o_cancel[port] = head_valid[port] && !head_dead[port] && head_held[port];
    assign o_cancel_cls[port] = head_tag[port].cls;
    assign req[port] = head_valid[port] && !head_dead[port] && !head_held[port] && i_m_tready[port]
        && !i_hold;
    assign pop[port] = grant[port] || o_cancel[port] || head_dead[port];
    assign o_room[port] = reserved_r[port] < beat_cnt_t'(BEAT_FIFO_DEPTH);
  end

  // Beat arbiter
  gtm_rr_arb #(
      .N(NUM_PORTS)
  ) u_beat_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (req),
      .i_advance  (send),
      .o_valid    (send),
      .o_grant    (grant),
      .o_grant_idx(send_port)
  );

  // Beat RAM
  beat_t wr_beat;

  assign wr_beat.info = i_wr_info;
  assign wr_beat.data = i_wr_data;

  gtm_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH($bits(beat_t))
  ) u_beat_ram (
      .i_clk  (i_clk),
      .i_re   (send),
      .i_raddr({send_port, rd_ptr_r[send_port]}),
      .o_rdata(out_beat),
      .i_we   (i_wr_valid),
      .i_waddr({i_wr_port, wr_ptr_r[i_wr_port]}),
      .i_wdata(wr_beat)
  );

  // Pointers, reservations and epochs
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic reserve;
    logic write;

    assign reserve = i_reserve_valid && i_reserve_port == port_t'(port);
    assign write   = i_wr_valid && i_wr_port == port_t'(port);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_ptr_r[port]   <= '0;
        wr_ptr_r[port]   <= '0;
        reserved_r[port] <= '0;
        epoch_r[port]    <= '0;
      end else begin
        if (pop[port]) begin
          rd_ptr_r[port] <= rd_ptr_r[port] + 1'b1;
        end
        if (write) begin
          wr_ptr_r[port] <= wr_ptr_r[port] + 1'b1;
        end
        reserved_r[port] <= reserved_r[port] + beat_cnt_t'(reserve) - beat_cnt_t'(pop[port]);
        if (o_cancel[port]) begin
          epoch_r[port][head_tag[port].cls] <= !epoch_r[port][head_tag[port].cls];
        end
      end
    end
  end

  // Slot tags
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    localparam int PORT = slot / BEAT_FIFO_DEPTH;
    localparam int INDEX = slot % BEAT_FIFO_DEPTH;

    logic write;
    logic retire;

    assign write = i_wr_valid && i_wr_port == port_t'(PORT) && wr_ptr_r[PORT] == beat_ptr_t'(INDEX);
    assign retire = pop[PORT] && rd_ptr_r[PORT] == beat_ptr_t'(INDEX);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_valid_r[slot] <= 1'b0;
      end else if (write) begin
        slot_valid_r[slot] <= 1'b1;
      end else if (retire) begin
        slot_valid_r[slot] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (write) begin
        slot_tag_r[slot] <= i_wr_tag;
      end
    end
  end

  // Output stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_port_r <= '0;
      started_valid_r <= 1'b0;
      started_node_r <= '0;
    end else begin
      out_valid_r <= send;
      out_port_r <= send_port;
      started_valid_r <= send && head_tag[send_port].first;
      if (send) begin
        started_node_r <= node_of(send_port, head_tag[send_port].cls);
      end
    end
  end

  assign o_started_valid = started_valid_r;
  assign o_started_node = started_node_r;
  assign o_epoch = epoch_r;

  assign o_m_tvalid = out_valid_r;
  assign o_m_tdest = out_port_r;
  assign o_m_tdata = out_beat.data;
  assign o_m_tlast = out_valid_r && out_beat.info.last;
  assign o_m_tkeep = out_valid_r && out_beat.info.last ? keep_of(out_beat.info.tail_bytes) : '1;

  assign o_free_valid = out_valid_r && !out_beat.info.mcast;
  assign o_free_cell = out_beat.info.cell_num;

  assign o_rel_valid = out_valid_r && out_beat.info.last;
  assign o_rel.qid = out_beat.info.qid;
  assign o_rel.iport = out_beat.info.iport;
  assign o_rel.prio = out_beat.info.prio;
  assign o_rel.cells = out_beat.info.cells;
  assign o_rel.headroom = out_beat.info.headroom;
  assign o_rel.rel_queue = 1'b1;
  assign o_rel.rel_shared = !out_beat.info.mcast;

  assign o_done_valid = o_rel_valid && out_beat.info.mcast;
  assign o_done = '{
          qid: out_beat.info.qid,
          iport: out_beat.info.iport,
          prio: out_beat.info.prio,
          headroom: out_beat.info.headroom,
          cells: out_beat.info.cells,
          first_cell: out_beat.info.first_cell
      };

`ifndef SYNTHESIS
  // One-cycle ready rule
  logic [NUM_PORTS-1:0] ready_prev_r;

  always_ff @(posedge i_clk) begin
    ready_prev_r <= i_m_tready;
  end

  a_ready_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_tvalid |-> ready_prev_r[o_m_tdest]);

  a_no_paused_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send |-> !(head_tag[send_port].first && i_pause[send_port][head_tag[send_port].cls]));

  a_free_with_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_valid |-> o_m_tvalid);

  a_write_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> !slot_valid_r[{
    i_wr_port, wr_ptr_r[i_wr_port]
  }]);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check
    a_reserve_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_reserve_valid && i_reserve_port == port_t'(port) |-> o_room[port]);

    a_reserved_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        reserved_r[port] <= beat_cnt_t'(BEAT_FIFO_DEPTH));

    a_pop_reserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pop[port] |-> reserved_r[port] != '0);
  end
`endif

endmodule
