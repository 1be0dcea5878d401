// Activation path of the queue stage, in two lanes of two stages each. The
// activation lane takes activations and moves from the queue manager in
// stream order, and the return lane takes migrating queues and queues back
// from flight or the wheel. The first stage of a lane reads the queue's node,
// the second holds the queue with its node and membership until it is
// appended to its list, absorbed or dropped. Both lanes share the one append
// port, and the return lane goes first. A lane that has waited long at the
// port forces a slot, which goes to the activation lane when both are due. A
// queue back from the wheel passes a settle slot ahead of the return lane's
// first stage.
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

    // Node written with the settings, and a setting not yet applied
    input logic                i_setting_we,
    input logic  [QADDR_W-1:0] i_setting_waddr,
    input node_t               i_setting_node,
    input logic                i_qcfg_waiting,
    input logic  [QADDR_W-1:0] i_qcfg_addr,

    // Look-ups of the queues entering the last stage of each lane
    output logic               o_read_valid,
    output logic [QADDR_W-1:0] o_read_addr,
    input  logic               i_read_listed,
    input  logic               i_read_away,
    output logic               o_ret_read_valid,
    output logic [QADDR_W-1:0] o_ret_read_addr,
    input  logic               i_ret_read_listed,
    input  logic               i_ret_read_pending,
    input  logic               i_ret_read_live,

    // Last stage of the activation lane
    output logic               o_act_valid,
    output logic [QADDR_W-1:0] o_act_addr,
    output node_t              o_act_node,
    output logic               o_act_absorb,

    // Last stage of the return lane
    output logic               o_ret_valid,
    output logic [QADDR_W-1:0] o_ret_addr,
    output logic               o_ret_pop,

    // Append to a class list
    output logic  o_append,
    output qid_t  o_append_qid,
    output node_t o_append_node,
    output logic  o_append_front,
    input  logic  i_append_blocked,

    // Slot taken from the picks for a lane that has waited long, and the
    // forced visit that goes ahead of it
    input  logic  i_visit_force,
    output logic  o_append_force,
    output logic  o_append_slot,

    // Node kept out of the picks while a queue waits to go to its front
    output logic  o_front_hold_nxt,
    output node_t o_front_node_nxt,

    // Move of a queue to a new node
    output logic  o_move_pop,
    output node_t o_move_node,
    output logic  o_move_done
);

  localparam int APPEND_WAIT = 29;
  localparam int APPEND_BOUND = APPEND_WAIT + 3;
  localparam int RETURN_BOUND = APPEND_BOUND + 1;
  localparam int WAIT_W = $clog2(APPEND_WAIT + 1);

  typedef logic [QADDR_W-1:0] qaddr_t;

  typedef struct packed {
    logic   valid;
    qaddr_t addr;
    node_t  data;
  } node_write_t;

  // Activation lane
  typedef struct packed {
    logic valid;
    act_t act;
  } act_read_t;

  typedef struct packed {
    logic  valid;
    logic  member;
    logic  away;
    node_t node;
    act_t  act;
  } act_stage_t;

  // Return lane. A merged return has taken an activation of its queue.
  typedef struct packed {
    logic valid;
    logic front;
    logic merged;
    qid_t qid;
  } settle_t;

  typedef struct packed {
    logic valid;
    logic migrate;
    logic front;
    logic merged;
    qid_t qid;
  } ret_read_t;

  typedef struct packed {
    logic  valid;
    logic  migrate;
    logic  front;
    logic  member;
    logic  pending;
    logic  live;
    node_t node;
    qid_t  qid;
  } ret_stage_t;

  logic                           act_fifo_full;
  logic                           act_fifo_empty;
  logic        [$bits(act_t)-1:0] act_fifo_data;
  act_t                           act_fifo_head;
  logic                           fifo_load;
  logic                           migrate_load;
  logic                           rejoin_load;
  logic                           ret_load;
  logic                           ret_take;
  logic                           settle_load;
  logic                           settle_move;
  settle_t                        settle_r;

  act_read_t                      act_read_r;
  act_stage_t                     act_r;
  logic                           act_advance;
  qaddr_t                         act_read_addr;
  node_t                          act_node_rdata;
  node_t                          act_read_node;
  act_t                           act_head;
  qaddr_t                         act_addr;
  logic                           act_pop;
  logic                           act_wants;
  logic                           act_absorb;
  logic                           act_append;
  logic                           act_is_queue;

  ret_read_t                      ret_read_r;
  ret_stage_t                     ret_r;
  logic                           ret_advance;
  logic                           ret_setting_hold;
  qaddr_t                         ret_read_addr;
  node_t                          ret_node_rdata;
  node_t                          ret_read_node;
  logic                           ret_pop;
  logic                           ret_wants;
  logic                           ret_append;
  logic                           ret_front;
  logic                           ret_goes;

  logic        [      WAIT_W-1:0] act_wait_r;
  logic        [      WAIT_W-1:0] act_wait_nxt;
  logic        [      WAIT_W-1:0] ret_wait_r;
  logic        [      WAIT_W-1:0] ret_wait_nxt;
  logic                           act_due;
  logic                           ret_due;
  logic                           append_force_r;
  logic                           append_for_act_r;
  logic                           append_slot;
  logic                           append_yield_r;
  logic                           append_yield_next_r;
  logic                           ret_slot_next_r;

  logic                           merge_last;
  logic                           merge_read;
  logic                           merge_settle;
  logic                           act_merge;
  logic                           move_waits;

  node_write_t                    node_wr;
  node_write_t                    node_wr_prev_r;
  logic                           front_hold_nxt;
  node_t                          front_node_nxt;
  logic                           move_pop;
  node_t                          move_node;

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

  // Node writes. Each lane reads its own copy of the nodes, because an
  // activation and a return are read in the same cycle. A read returns the
  // old node when it meets a write, so the write of the cycle before and that
  // of the current cycle are forwarded to the lane that takes its read data.
  always_comb begin
    node_wr = '{valid: i_setting_we, addr: i_setting_waddr, data: i_setting_node};
    if (move_pop) begin
      node_wr = '{valid: 1'b1, addr: act_addr, data: move_node};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_wr_prev_r <= '0;
    end else begin
      node_wr_prev_r <= node_wr;
    end
  end

  function automatic node_t node_seen(qaddr_t addr, node_t rdata, node_write_t now,
                                      node_write_t prev);
    if (now.valid && now.addr == addr) begin
      return now.data;
    end else if (prev.valid && prev.addr == addr) begin
      return prev.data;
    end
    return rdata;
  endfunction

  // Activation lane, first stage. The read is repeated every cycle while the
  // activation waits, because read data lasts one cycle only.
  assign act_advance = act_read_r.valid && (!act_r.valid || act_pop);
  assign fifo_load = !act_fifo_empty && (!act_read_r.valid || act_advance);
  assign act_read_addr = fifo_load ? qaddr_t'(act_fifo_head.qid) : qaddr_t'(act_read_r.act.qid);

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(NODE_W)
  ) u_node_ram (
      .i_clk  (i_clk),
      .i_re   (fifo_load || act_read_r.valid),
      .i_raddr(act_read_addr),
      .o_rdata(act_node_rdata),
      .i_we   (node_wr.valid),
      .i_waddr(node_wr.addr),
      .i_wdata(node_wr.data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_read_r <= '0;
    end else if (fifo_load) begin
      act_read_r <= '{valid: 1'b1, act: act_fifo_head};
    end else if (act_advance) begin
      act_read_r.valid <= 1'b0;
    end
  end

  assign o_read_valid = act_read_r.valid;
  assign o_read_addr  = qaddr_t'(act_read_r.act.qid);
  assign act_read_node = node_seen(o_read_addr, act_node_rdata, node_wr, node_wr_prev_r);

  // Return lane, first stage. A queue back from the wheel waits one cycle
  // in the settle slot, so that its first decision comes 6 cycles after its
  // expiry, which the rejoin lead and the open mark of its bucket are set
  // for. Without it the decision could come one cycle before the open cycle
  // and be voided. The slot keeps the lane at one return per cycle, where a
  // wait in the first stage would halve it. The settled queue goes first,
  // then a migration, then the other returns. A return also waits in the
  // first stage while a setting of its queue is taken and not yet applied,
  // so that it reads the live bit that the setting leaves.
  assign ret_setting_hold = i_qcfg_waiting && i_qcfg_addr == qaddr_t'(ret_read_r.qid);
  assign ret_advance = ret_read_r.valid && !ret_setting_hold && (!ret_r.valid || ret_pop);
  assign ret_take = !ret_read_r.valid || ret_advance;
  assign settle_move = settle_r.valid && ret_take;
  assign migrate_load = i_migrate_valid && ret_take && !settle_move;
  assign settle_load = !i_rejoin_empty && i_rejoin_wheel && (!settle_r.valid || settle_move);
  assign rejoin_load = !i_rejoin_empty
      && (i_rejoin_wheel ? settle_load : ret_take && !settle_move && !migrate_load);
  assign ret_load = settle_move || migrate_load || rejoin_load && !i_rejoin_wheel;

  always_comb begin
    if (settle_move) begin
      ret_read_addr = qaddr_t'(settle_r.qid);
    end else if (migrate_load) begin
      ret_read_addr = qaddr_t'(i_migrate_qid);
    end else if (rejoin_load && !i_rejoin_wheel) begin
      ret_read_addr = qaddr_t'(i_rejoin_qid);
    end else begin
      ret_read_addr = qaddr_t'(ret_read_r.qid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (settle_load) begin
      settle_r <= '{valid: 1'b1, front: i_rejoin_front, merged: 1'b0, qid: i_rejoin_qid};
    end else if (settle_move) begin
      settle_r.valid <= 1'b0;
    end else if (merge_settle) begin
      settle_r.merged <= 1'b1;
    end
  end

  assign o_migrate_load = migrate_load;
  assign o_rejoin_load  = rejoin_load;

  gtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(NODE_W)
  ) u_ret_node_ram (
      .i_clk  (i_clk),
      .i_re   (ret_load || ret_read_r.valid),
      .i_raddr(ret_read_addr),
      .o_rdata(ret_node_rdata),
      .i_we   (node_wr.valid),
      .i_waddr(node_wr.addr),
      .i_wdata(node_wr.data)
  );

  // Lane hazards. An activation in its last stage that meets a return of its
  // own queue in either stage of the other lane merges into it: the return
  // then holds packets, and the activation leaves without absorbing. A move
  // waits while its queue is in the return lane, because that return has
  // read the old node.
  assign act_is_queue = act_r.valid && act_head.op == ACT_QUEUE;
  assign merge_last = act_is_queue && ret_r.valid && ret_r.qid == act_head.qid;
  assign merge_read = act_is_queue && ret_read_r.valid && ret_read_r.qid == act_head.qid;
  assign merge_settle = act_is_queue && settle_r.valid && settle_r.qid == act_head.qid;
  assign act_merge = merge_last || merge_read || merge_settle;
  assign move_waits = act_r.valid && act_head.op == ACT_MOVE
      && (ret_r.valid && ret_r.qid == act_head.qid
        || ret_read_r.valid && ret_read_r.qid == act_head.qid
        || settle_r.valid && settle_r.qid == act_head.qid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_read_r <= '0;
    end else if (settle_move) begin
      ret_read_r <= '{
          valid: 1'b1,
          migrate: 1'b0,
          front: settle_r.front,
          merged: settle_r.merged || merge_settle,
          qid: settle_r.qid
      };
    end else if (migrate_load) begin
      ret_read_r <= '{valid: 1'b1, migrate: 1'b1, front: 1'b0, merged: 1'b0, qid: i_migrate_qid};
    end else if (rejoin_load && !i_rejoin_wheel) begin
      ret_read_r <= '{
          valid: 1'b1,
          migrate: 1'b0,
          front: i_rejoin_front,
          merged: 1'b0,
          qid: i_rejoin_qid
      };
    end else if (ret_advance) begin
      ret_read_r.valid <= 1'b0;
    end else if (merge_read) begin
      ret_read_r.merged <= 1'b1;
    end
  end

  assign o_ret_read_valid = ret_read_r.valid;
  assign o_ret_read_addr  = qaddr_t'(ret_read_r.qid);
  assign ret_read_node = node_seen(o_ret_read_addr, ret_node_rdata, node_wr, node_wr_prev_r);

  // Return lane, last stage. A returning queue is in no list, and it is
  // appended when it holds packets and is still live. A migrating queue is
  // appended unless an activation has put it in its new list already.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_r <= '0;
    end else if (ret_advance) begin
      ret_r <= '{
          valid: 1'b1,
          migrate: ret_read_r.migrate,
          front: ret_read_r.front,
          member: i_ret_read_listed || act_append && act_head.qid == ret_read_r.qid,
          pending: i_ret_read_pending || ret_read_r.merged || merge_read,
          live: i_ret_read_live,
          node: ret_read_node,
          qid: ret_read_r.qid
      };
    end else if (ret_pop) begin
      ret_r.valid <= 1'b0;
    end else if (merge_last) begin
      ret_r.pending <= 1'b1;
    end
  end

  assign ret_front = ret_r.valid && !ret_r.migrate && ret_r.front;
  assign ret_wants = ret_r.valid && !ret_r.member
      && (ret_r.migrate || (ret_r.pending || merge_last) && ret_r.live);
  assign ret_goes = ret_wants && !append_yield_r;
  assign ret_append = ret_goes && !i_append_blocked;
  assign ret_pop = ret_r.valid && (!ret_wants || ret_append);

  // Activation lane, last stage. The membership is looked up as the
  // activation enters this stage, to keep that lookup out of the append, and
  // a change made in the same cycle by the other last stage is forwarded.
  // Only the two lanes append, so a queue found in no list stays so. A queue
  // found listed may leave while the activation waits, but only when a flush
  // has emptied it, and the activation is then rightly dropped. A queue
  // found away stays away until its return, which the activation meets in
  // the other lane and merges into, with two exceptions that never meet a
  // queue held here: the open reply and the expiry of an emptied queue.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r <= '0;
    end else if (act_advance) begin
      act_r <= '{
          valid: 1'b1,
          member: i_read_listed || o_append && o_append_qid == act_read_r.act.qid,
          away: i_read_away && !(ret_pop && !ret_r.migrate && ret_r.qid == act_read_r.act.qid),
          node: act_read_node,
          act: act_read_r.act
      };
    end else if (act_pop) begin
      act_r.valid <= 1'b0;
    end
  end

  assign act_head = act_r.act;
  assign act_addr = qaddr_t'(act_head.qid);
  assign act_wants = act_is_queue && !act_merge && !act_r.member && !act_r.away;
  assign act_absorb = act_is_queue && !act_merge && !act_r.member && act_r.away;
  assign act_append = act_wants && !ret_goes && !i_append_blocked;
  assign act_pop = act_r.valid && !move_waits && (!act_wants || act_append);

  // Append port, returns first
  assign o_append = ret_append || act_append;
  assign o_append_qid = ret_goes ? ret_r.qid : act_head.qid;
  assign o_append_node = ret_goes ? ret_r.node : act_r.node;
  assign o_append_front = ret_goes && ret_front;

  // Forced append slots. A lane that has waited APPEND_WAIT cycles holds the
  // picks for one cycle, so that no rotation takes the link port two cycles
  // later. A forced visit in the same cycle goes first and the slot follows.
  // When both lanes are due, the activation lane takes the slot and the
  // return lane the next one. The return lane yields the port in the cycle
  // of an activation's slot, and goes first anyway in its own. Each lane
  // counts its own wait, in a register to keep the append decision off the
  // pick enable, and is due again only after its slot has come.
  assign act_wait_nxt = act_wants && !act_append
      ? act_wait_r + WAIT_W'(act_wait_r != WAIT_W'(APPEND_WAIT)) : '0;
  assign ret_wait_nxt = ret_wants && !ret_append
      ? ret_wait_r + WAIT_W'(ret_wait_r != WAIT_W'(APPEND_WAIT)) : '0;
  assign append_slot = append_force_r && !i_visit_force;
  assign act_due = act_wait_nxt == WAIT_W'(APPEND_WAIT) && !(append_slot && append_for_act_r)
      && !append_yield_next_r;
  assign ret_due = ret_wait_nxt == WAIT_W'(APPEND_WAIT) && !(append_slot && !append_for_act_r)
      && !ret_slot_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_wait_r          <= '0;
      ret_wait_r          <= '0;
      append_force_r      <= 1'b0;
      append_for_act_r    <= 1'b0;
      append_yield_next_r <= 1'b0;
      append_yield_r      <= 1'b0;
      ret_slot_next_r     <= 1'b0;
    end else begin
      act_wait_r          <= act_wait_nxt;
      ret_wait_r          <= ret_wait_nxt;
      append_force_r      <= act_due || ret_due;
      append_for_act_r    <= act_due;
      append_yield_next_r <= append_slot && append_for_act_r;
      append_yield_r      <= append_yield_next_r;
      ret_slot_next_r     <= append_slot && !append_for_act_r;
    end
  end

  assign o_append_force = append_force_r;
  assign o_append_slot  = append_slot;

  assign o_act_valid = act_r.valid;
  assign o_act_addr = act_addr;
  assign o_act_node = act_r.node;
  assign o_act_absorb = act_absorb;
  assign o_ret_valid = ret_r.valid;
  assign o_ret_addr = qaddr_t'(ret_r.qid);
  assign o_ret_pop = ret_pop && !ret_r.migrate;

  // A queue back from a cold refill goes to the front of its list. Its node
  // is kept from being picked while it waits here, and it waits while that
  // node is being updated, so no head taken by a pick is moved.
  assign front_hold_nxt = ret_advance ? !ret_read_r.migrate && ret_read_r.front
      : ret_front && !ret_pop;
  assign front_node_nxt = ret_advance ? ret_read_node : ret_r.node;

  assign o_front_hold_nxt = front_hold_nxt;
  assign o_front_node_nxt = front_node_nxt;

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

  a_one_append :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ret_append && act_append));

  // A queue is in the return lane at most once
  a_one_return_each :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ret_read_r.valid && ret_r.valid && ret_read_r.qid == ret_r.qid)
      && !(settle_r.valid && ret_read_r.valid && settle_r.qid == ret_read_r.qid)
      && !(settle_r.valid && ret_r.valid && settle_r.qid == ret_r.qid));

  // A returning queue was in no list, and a merged activation found it away
  // or in no list too
  a_return_not_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ret_r.valid && !ret_r.migrate |-> !ret_r.member);

  a_merged_not_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_merge && !ret_r.migrate && merge_last |-> !act_r.member);

  // Neither a move nor an absorb passes a return of its queue
  a_move_after_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      move_pop |-> !(ret_read_r.valid && ret_read_r.qid == act_head.qid)
      && !(ret_r.valid && ret_r.qid == act_head.qid)
      && !(settle_r.valid && settle_r.qid == act_head.qid));

  a_absorb_before_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_absorb |-> !(ret_read_r.valid && ret_read_r.qid == act_head.qid)
      && !(ret_r.valid && ret_r.qid == act_head.qid)
      && !(settle_r.valid && settle_r.qid == act_head.qid));

  // A blocked append holds its lane
  a_append_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ret_wants && (i_append_blocked || append_yield_r) |=> ret_r.valid && $stable(
      ret_r.qid
  ));

  // An activation waits at most APPEND_BOUND cycles for its append: the
  // forced slot, one more for a forced visit, and two to the free link port.
  // A return can wait one cycle more, for the slot of an activation.
  int append_gap;
  int return_gap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !(act_wants && !act_append)) begin
      append_gap <= 0;
    end else begin
      append_gap <= append_gap + 1;
    end
    if (!i_rst_n || !(ret_wants && !ret_append)) begin
      return_gap <= 0;
    end else begin
      return_gap <= return_gap + 1;
    end
  end

  a_append_within_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) append_gap <= APPEND_BOUND);

  a_return_within_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) return_gap <= RETURN_BOUND);

  a_forced_append_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      append_yield_r && act_wants |-> act_append);

`endif

endmodule
