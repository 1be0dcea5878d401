// Activation path of the queue stage. Activations from the queue manager,
// queues coming back from flight or the wheel, and migrating queues share
// one path of two stages. The first reads the queue's node, the second
// holds the queue with its node and membership until it is appended to its
// list or dropped. A move passes the same way and writes the new node.
module gtm_queue_sched_act
  import gtm_pkg::*;
#(
    parameter  int NUM_QUEUES     = 4096,
    parameter  int ACT_FIFO_DEPTH = 4,
    localparam int QADDR_W        = $clog2(NUM_QUEUES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Activations from the queue manager
    input  logic i_act_valid,
    input  act_t i_act,
    input  logic i_act_ready,
    output logic o_act_fifo_full,

    // Queues coming back, and a migrating queue
    input  logic i_rejoin_empty,
    input  qid_t i_rejoin_qid,
    input  logic i_rejoin_front,
    input  logic i_rejoin_wheel,
    output logic o_rejoin_load,
    input  logic i_migrate_valid,
    input  qid_t i_migrate_qid,
    output logic o_migrate_load,

    // Node written with the settings
    input logic                i_setting_we,
    input logic  [QADDR_W-1:0] i_setting_waddr,
    input node_t               i_setting_node,

    // Look-ups of the queue entering the last stage
    output logic o_read_valid,
    output logic [QADDR_W-1:0] o_read_addr,
    input logic i_read_listed,
    input logic i_read_away,
    input logic i_read_pending,
    input logic i_read_live,

    // Last stage, and its append to a class list
    output logic  o_act_valid,
    output qid_t  o_act_qid,
    output node_t o_act_node,
    output logic  o_act_front,
    input  logic  i_act_blocked,
    output logic  o_act_append,
    output logic  o_act_rejoin_pop,
    output logic  o_act_absorb,

    // Node kept out of the picks while a queue waits to go to its front
    output logic  o_front_hold_nxt,
    output node_t o_front_node_nxt,
    output logic  o_front_hold,
    output node_t o_front_node,

    // Move of a queue to a new node
    output logic  o_move_pop,
    output node_t o_move_node,
    output logic  o_move_done,

    /* verilator lint_off UNUSEDSIGNAL */
    input logic  i_upd_served,
    input qid_t  i_upd_qid,
    input node_t i_upd_node
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef logic [QADDR_W-1:0] qaddr_t;

  // Activation or return taken from its FIFO, waiting for its node
  typedef struct packed {
    logic valid;
    logic rejoin;
    logic front;
    logic settle;
    act_t act;
  } act_read_t;

  // Activation with the node and membership of its queue
  typedef struct packed {
    logic  valid;
    logic  rejoin;
    logic  front;
    logic  member;
    logic  away;
    logic  pending;
    logic  live;
    node_t node;
    act_t  act;
  } act_stage_t;

  logic                          act_fifo_full;
  logic                          act_fifo_empty;
  logic       [$bits(act_t)-1:0] act_fifo_data;
  act_t                          act_fifo_head;
  logic                          act_load;
  logic                          migrate_load;
  logic                          rejoin_load;
  logic                          fifo_load;
  act_read_t                     act_read_r;
  logic                          act_advance;
  qaddr_t                        act_read_addr;
  node_t                         act_node_rdata;
  act_stage_t                    act_r;
  act_t                          act_head;
  qaddr_t                        act_addr;
  node_t                         act_node;
  logic                          act_member;
  logic                          act_pop;
  logic                          act_append;
  logic                          act_front;
  logic                          act_rejoin_append;
  logic                          front_hold_nxt;
  node_t                         front_node_nxt;
  logic                          front_hold_r;
  node_t                         front_node_r;
  logic                          move_pop;
  node_t                         move_node;

  // Activations
  gtm_fifo #(
      .DEPTH(ACT_FIFO_DEPTH),
      .WIDTH($bits(act_t))
  ) u_act_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_act_valid && i_act_ready),
      .i_data (i_act),
      .o_full (act_fifo_full),
      .i_pop  (fifo_load),
      .o_data (act_fifo_data),
      .o_empty(act_fifo_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // The activation count is not needed, only full and empty
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_act_fifo_full = act_fifo_full;
  assign act_fifo_head = act_t'(act_fifo_data);

  // An activation carries only its queue, so its node is read from a copy of
  // the settings that holds port and class. The read is repeated every cycle
  // while the activation waits, because read data lasts one cycle only.
  // A queue back from the wheel waits here one cycle more, so that its first
  // decision comes 6 cycles after its expiry, which the rejoin lead and the
  // open mark of its bucket are set for. Without it the decision could come
  // one cycle before the open cycle and be voided.
  assign act_advance = act_read_r.valid && !act_read_r.settle && (!act_r.valid || act_pop);
  assign migrate_load = i_migrate_valid && (!act_read_r.valid || act_advance);
  assign rejoin_load = !migrate_load && !i_rejoin_empty && (!act_read_r.valid || act_advance);
  assign fifo_load = !migrate_load && !rejoin_load && !act_fifo_empty
      && (!act_read_r.valid || act_advance);
  assign act_load = migrate_load || rejoin_load || fifo_load;
  always_comb begin
    if (migrate_load) begin
      act_read_addr = qaddr_t'(i_migrate_qid);
    end else if (rejoin_load) begin
      act_read_addr = qaddr_t'(i_rejoin_qid);
    end else if (fifo_load) begin
      act_read_addr = qaddr_t'(act_fifo_head.qid);
    end else begin
      act_read_addr = qaddr_t'(act_read_r.act.qid);
    end
  end

  assign o_migrate_load = migrate_load;
  assign o_rejoin_load  = rejoin_load;

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(NODE_W)
  ) u_node_ram (
      .i_clk  (i_clk),
      .i_re   (act_load || act_read_r.valid),
      .i_raddr(act_read_addr),
      .o_rdata(act_node_rdata),
      .i_we   (i_setting_we || move_pop),
      .i_waddr(move_pop ? act_addr : i_setting_waddr),
      .i_wdata(move_pop ? move_node : i_setting_node)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_read_r <= '0;
    end else if (migrate_load) begin
      act_read_r <= '{
          valid: 1'b1,
          rejoin: 1'b0,
          front: 1'b0,
          settle: 1'b0,
          act: '{op: ACT_QUEUE, qid: i_migrate_qid, port: '0, cls: '0}
      };
    end else if (rejoin_load) begin
      act_read_r <= '{
          valid: 1'b1,
          rejoin: 1'b1,
          front: i_rejoin_front,
          settle: i_rejoin_wheel,
          act: '{op: ACT_QUEUE, qid: i_rejoin_qid, port: '0, cls: '0}
      };
    end else if (fifo_load) begin
      act_read_r <= '{
          valid: 1'b1,
          rejoin: 1'b0,
          front: 1'b0,
          settle: 1'b0,
          act: act_fifo_head
      };
    end else if (act_advance) begin
      act_read_r.valid <= 1'b0;
    end else begin
      act_read_r.settle <= 1'b0;
    end
  end

  assign o_read_valid = act_read_r.valid;
  assign o_read_addr  = qaddr_t'(act_read_r.act.qid);

  // The membership is looked up as the activation enters its last stage, to
  // keep that lookup out of the append. Only the activation path appends, so
  // a queue found in no list stays so. A queue found listed may leave while
  // the activation waits, but only when a flush has emptied it, and the
  // activation is then rightly dropped. A queue found out stays out too,
  // apart from the change made by the entry it follows. Only this stage
  // brings a queue back from flight or the wheel, with two exceptions that
  // never meet a queue held here: the open reply and the expiry of an
  // emptied queue.
  logic act_read_same;
  logic act_absorb;

  assign act_absorb = act_pop && !act_r.rejoin && !act_member && act_r.away
      && act_head.op == ACT_QUEUE;
  assign act_read_same = act_pop && act_head.qid == act_read_r.act.qid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r <= '0;
    end else if (act_advance) begin
      act_r <= '{
          valid: 1'b1,
          rejoin: act_read_r.rejoin,
          front: act_read_r.front,
          member: i_read_listed,
          away: act_read_same && act_r.rejoin ? 1'b0 : i_read_away,
          pending: act_read_same ? !act_r.rejoin && (act_absorb || act_r.pending) : i_read_pending,
          live: i_read_live,
          node: move_pop && act_head.qid == act_read_r.act.qid ? move_node : act_node_rdata,
          act: act_read_r.act
      };
    end else if (act_pop) begin
      act_r.valid <= 1'b0;
    end
  end

  assign act_head = act_r.act;
  assign act_addr = qaddr_t'(act_head.qid);
  assign act_node = act_r.node;
  assign act_member = act_r.member;
  // A queue back from a cold refill goes to the front of its list. Its node
  // is kept from being picked while it waits here, and it waits while that
  // node is being updated, so no head taken by a pick is moved.
  assign act_front = act_r.rejoin && act_r.front;

  assign front_hold_nxt = act_advance ? act_read_r.rejoin && act_read_r.front
      : act_r.valid && !act_pop && act_front;
  assign front_node_nxt = act_advance ? (move_pop && act_head.qid == act_read_r.act.qid ? move_node
      : act_node_rdata) : act_node;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_hold_r <= 1'b0;
      front_node_r <= '0;
    end else begin
      front_hold_r <= front_hold_nxt;
      front_node_r <= front_node_nxt;
    end
  end
  assign act_pop = act_r.valid && !i_act_blocked;
  assign act_rejoin_append = act_r.rejoin && act_r.pending && act_r.live;
  assign act_append = act_pop && !act_member && act_head.op == ACT_QUEUE
      && (act_r.rejoin ? act_rejoin_append : !act_r.away);

  assign o_act_valid = act_r.valid;
  assign o_act_qid = act_head.qid;
  assign o_act_node = act_node;
  assign o_act_front = act_front;
  assign o_act_append = act_append;
  assign o_act_rejoin_pop = act_pop && act_r.rejoin;
  assign o_act_absorb = act_absorb;
  assign o_front_hold_nxt = front_hold_nxt;
  assign o_front_node_nxt = front_node_nxt;
  assign o_front_hold = front_hold_r;
  assign o_front_node = front_node_r;

  // A move takes its new node at once
  assign move_pop = act_pop && act_head.op == ACT_MOVE;
  assign move_node = node_of(act_head.port, act_head.cls);
  assign o_move_pop = move_pop;
  assign o_move_node = move_node;
  assign o_move_done = move_pop;

`ifndef SYNTHESIS
  a_act_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act_valid && !i_act_ready |=> i_act_valid && $stable(
      i_act
  ));

  a_act_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act_valid |-> int'(i_act.qid) < NUM_QUEUES);

  // Node of each queue as settings and moves give it
  node_t node_shadow[NUM_QUEUES];

  always_ff @(posedge i_clk) begin
    if (i_setting_we) begin
      node_shadow[i_setting_waddr] <= i_setting_node;
    end
    if (move_pop) begin
      node_shadow[act_addr] <= move_node;
    end
  end

  a_served_queue_in_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_served |-> node_shadow[qaddr_t'(i_upd_qid)] == i_upd_node);
`endif

endmodule
