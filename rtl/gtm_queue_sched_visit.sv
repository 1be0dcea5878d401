// Moves and migration visits of the queue stage. A move takes its new node
// at once, and a queue still in its old list is marked moved, as is a queue
// whose delete waits for it to leave its list. A marked queue leaves its old
// list when it reaches the head there. The nodes that hold marked queues are
// visited in turn, so that they migrate even when the class stage cannot
// pick them. A visit takes a cycle without a pick, at most one in 16 cycles,
// and takes the slot from the picks only after waiting 16 cycles more.
module gtm_queue_sched_visit
  import gtm_pkg::*;
#(
    parameter  int NUM_QUEUES = 4096,
    localparam int QADDR_W    = $clog2(NUM_QUEUES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_busy,

    // Delete requests and the membership of their queue
    input logic  i_qcfg_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input qcfg_t i_qcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  i_qcfg_listed,

    // Move in the activation stage
    input logic i_move_pop,
    input logic [QADDR_W-1:0] i_act_addr,
    input node_t i_act_node,
    input node_t i_move_node,
    input logic i_act_listed,

    // Update stage
    input  qid_t  i_upd_qid,
    input  node_t i_upd_node,
    input  logic  i_upd_leave,
    input  logic  i_upd_migrate,
    output logic  o_upd_moved,
    output logic  o_upd_evict,

    // Queue waiting to migrate, taken by the activation path
    output logic o_migrate_valid,
    output qid_t o_migrate_qid,
    input  logic i_migrate_load,

    // Visit offered for a cycle without a pick, and the slot taken from the
    // picks after a long wait
    input  logic  i_pick_valid,
    output logic  o_visit_offer,
    output logic  o_visit_force,
    output node_t o_visit_node
);

  localparam int COUNT_W = $clog2(NUM_QUEUES + 1);
  localparam int VISIT_PERIOD = 16;
  localparam int VISIT_WAIT = 16;
  localparam int SINCE_W = $clog2(VISIT_PERIOD + VISIT_WAIT + 1);
  localparam int VISIT_GROUP_SIZE = 16;
  localparam int VISIT_GROUPS = NUM_NODES / VISIT_GROUP_SIZE;
  localparam int VISIT_GROUP_W = $clog2(VISIT_GROUPS);
  localparam int VISIT_MEMBER_W = $clog2(VISIT_GROUP_SIZE);

  typedef logic [QADDR_W-1:0] qaddr_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Change of a moved flag, applied one cycle after it is decided
  typedef struct packed {
    logic   valid;
    qaddr_t addr;
    node_t  node;
  } moved_event_t;

  qaddr_t                            qcfg_in_addr;
  node_t                             qcfg_in_node;
  qaddr_t                            upd_addr;
  logic                              move_member;
  logic         [    NUM_QUEUES-1:0] moved_r;
  logic         [    NUM_QUEUES-1:0] moved_nxt;
  count_t                            moved_count_r      [   NUM_NODES];
  count_t                            moved_count_nxt    [   NUM_NODES];
  logic         [     NUM_NODES-1:0] moved_held_r;
  moved_event_t                      moved_set_r;
  moved_event_t                      moved_mark_r;
  moved_event_t                      moved_clear_r;
  logic                              move_set;
  logic                              act_moved;
  logic                              qcfg_moved;
  logic                              upd_moved;
  logic                              migrate_valid_r;
  qid_t                              migrate_qid_r;
  logic         [       SINCE_W-1:0] visit_since_r;
  logic         [       SINCE_W-1:0] visit_since_nxt;
  logic                              visit_taken;
  logic         [  VISIT_GROUPS-1:0] group_held_r;
  logic         [  VISIT_GROUPS-1:0] group_after_r;
  logic         [VISIT_MEMBER_W-1:0] group_first_r      [VISIT_GROUPS];
  logic         [VISIT_MEMBER_W-1:0] group_first_after_r[VISIT_GROUPS];
  logic                              visit_want;
  node_t                             visit_want_node;
  logic                              visit_offer_r;
  logic                              visit_force_r;
  node_t                             visit_node_r;
  node_t                             visit_last_r;
  logic                              upd_evict;
  logic                              evict_mark;
  logic                              evict_valid_r;
  qid_t                              evict_qid_r;

  assign qcfg_in_addr = qaddr_t'(i_qcfg.qid);
  assign qcfg_in_node = node_of(i_qcfg.port, i_qcfg.cls);
  assign upd_addr = qaddr_t'(i_upd_qid);

  // A queue still in its old list is marked. Its membership is taken now,
  // since the update of this cycle may drop it.
  assign move_member = i_act_listed && !(i_upd_leave && upd_addr == i_act_addr)
      && i_act_node != i_move_node;

  // A delete waits for its queue to leave its class list, which a flush has
  // emptied. The queue is marked like a moved one, so that the visits reach it
  // even when its class is never picked, and it leaves without activation.
  assign evict_mark = i_qcfg_valid && !i_qcfg.enable && !i_init_busy && !evict_valid_r
      && i_qcfg_listed
      && !(i_upd_leave && upd_addr == qcfg_in_addr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evict_valid_r <= 1'b0;
      evict_qid_r   <= '0;
    end else if (evict_mark) begin
      evict_valid_r <= 1'b1;
      evict_qid_r   <= i_qcfg.qid;
    end else if (i_upd_leave && upd_evict) begin
      evict_valid_r <= 1'b0;
    end
  end

  assign upd_evict = evict_valid_r && i_upd_qid == evict_qid_r;
  assign o_upd_evict = upd_evict;

  // Moved flags and per-class counts. Every change is registered first and
  // applied in the next cycle, to keep the 4,096 flag enables and the count
  // arithmetic off the path from the queue manager's read. Until then the
  // flag is forwarded from the registered change. A flag that is cleared
  // belongs to a queue that just left its list, so nothing reads it in the
  // cycle before the clear lands.
  assign upd_moved = moved_r[upd_addr]
      || moved_set_r.valid && moved_set_r.addr == upd_addr
      || moved_mark_r.valid && moved_mark_r.addr == upd_addr;
  assign o_upd_moved = upd_moved;
  assign act_moved = moved_r[i_act_addr]
      || moved_set_r.valid && moved_set_r.addr == i_act_addr
      || moved_mark_r.valid && moved_mark_r.addr == i_act_addr;
  assign qcfg_moved = moved_r[qcfg_in_addr]
      || moved_set_r.valid && moved_set_r.addr == qcfg_in_addr
      || moved_mark_r.valid && moved_mark_r.addr == qcfg_in_addr;
  assign move_set = i_move_pop && move_member && !act_moved;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moved_set_r   <= '0;
      moved_mark_r  <= '0;
      moved_clear_r <= '0;
    end else begin
      moved_set_r   <= '{valid: move_set, addr: i_act_addr, node: i_act_node};
      moved_mark_r  <= '{valid: evict_mark && !qcfg_moved, addr: qcfg_in_addr, node: qcfg_in_node};
      moved_clear_r <= '{valid: i_upd_leave && upd_moved, addr: upd_addr, node: i_upd_node};
    end
  end

  always_comb begin
    moved_nxt = moved_r;
    if (moved_set_r.valid) begin
      moved_nxt[moved_set_r.addr] = 1'b1;
    end
    if (moved_mark_r.valid) begin
      moved_nxt[moved_mark_r.addr] = 1'b1;
    end
    if (moved_clear_r.valid) begin
      moved_nxt[moved_clear_r.addr] = 1'b0;
    end
  end

  for (genvar node = 0; node < NUM_NODES; node++) begin : g_moved_count
    logic [1:0] gained;

    assign gained = 2'(moved_set_r.valid && moved_set_r.node == node_t'(node))
        + 2'(moved_mark_r.valid && moved_mark_r.node == node_t'(node));
    assign moved_count_nxt[node] = moved_count_r[node] + count_t'(gained)
        - count_t'(moved_clear_r.valid && moved_clear_r.node == node_t'(node));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moved_r <= '0;
      moved_held_r <= '0;
      for (int node = 0; node < NUM_NODES; node++) begin
        moved_count_r[node] <= '0;
      end
    end else begin
      moved_r <= moved_nxt;
      for (int node = 0; node < NUM_NODES; node++) begin
        moved_count_r[node] <= moved_count_nxt[node];
        moved_held_r[node]  <= moved_count_nxt[node] != '0;
      end
    end
  end

  // A migrating queue waits here for the activation path, ahead of the FIFO
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      migrate_valid_r <= 1'b0;
      migrate_qid_r   <= '0;
    end else if (i_upd_migrate && !upd_evict) begin
      migrate_valid_r <= 1'b1;
      migrate_qid_r   <= i_upd_qid;
    end else if (i_migrate_load) begin
      migrate_valid_r <= 1'b0;
    end
  end

  assign o_migrate_valid = migrate_valid_r;
  assign o_migrate_qid   = migrate_qid_r;

  // Migration visits, in turn over the nodes that hold moved queues: the
  // first such node after the last one visited, else the lowest. The search
  // takes two cycles to meet the clock. The lowest such node of each group
  // of 16 is registered first, and the choice of the group follows. The
  // groups are one cycle old, so the chosen node is checked against the
  // current flags, and a node whose last moved queue has just left gets no
  // visit. The search then runs again with the new flags.
  for (genvar group = 0; group < VISIT_GROUPS; group++) begin : g_visit_group
    logic [VISIT_GROUP_SIZE-1:0] held;
    logic [VISIT_GROUP_SIZE-1:0] after;
    logic [  VISIT_MEMBER_W-1:0] first;
    logic [  VISIT_MEMBER_W-1:0] first_after;

    for (genvar member = 0; member < VISIT_GROUP_SIZE; member++) begin : g_member
      assign held[member] = moved_held_r[group*VISIT_GROUP_SIZE+member];
    end

    always_comb begin
      first = '0;
      first_after = '0;
      for (int member = VISIT_GROUP_SIZE - 1; member >= 0; member--) begin
        after[member] = held[member] && node_t'(group * VISIT_GROUP_SIZE + member) > visit_last_r;
        if (held[member]) begin
          first = VISIT_MEMBER_W'(member);
        end
        if (after[member]) begin
          first_after = VISIT_MEMBER_W'(member);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        group_held_r[group] <= 1'b0;
        group_after_r[group] <= 1'b0;
        group_first_r[group] <= '0;
        group_first_after_r[group] <= '0;
      end else begin
        group_held_r[group] <= held != '0;
        group_after_r[group] <= after != '0;
        group_first_r[group] <= first;
        group_first_after_r[group] <= first_after;
      end
    end
  end

  always_comb begin
    visit_want_node = '0;
    for (int group = VISIT_GROUPS - 1; group >= 0; group--) begin
      if (group_held_r[group]) begin
        visit_want_node = {VISIT_GROUP_W'(group), group_first_r[group]};
      end
    end
    for (int group = VISIT_GROUPS - 1; group >= 0; group--) begin
      if (group_after_r[group]) begin
        visit_want_node = {VISIT_GROUP_W'(group), group_first_after_r[group]};
      end
    end
    visit_want = group_held_r != '0 && moved_held_r[visit_want_node];
  end

  // Visit slot. The offer stands from 16 cycles after the last visit, and
  // its node follows the search until a cycle without a pick takes it. From
  // 32 cycles on the picks are held for it, so that a node is visited even
  // when every slot has a pick.
  assign visit_taken = visit_offer_r && !i_pick_valid;
  assign visit_since_nxt = visit_taken ? SINCE_W'(1)
      : visit_since_r + SINCE_W'(visit_since_r != SINCE_W'(VISIT_PERIOD + VISIT_WAIT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visit_since_r <= '0;
      visit_offer_r <= 1'b0;
      visit_force_r <= 1'b0;
      visit_node_r  <= '0;
      visit_last_r  <= '0;
    end else begin
      visit_since_r <= visit_since_nxt;
      visit_offer_r <= visit_want && visit_since_nxt >= SINCE_W'(VISIT_PERIOD);
      visit_force_r <= visit_want && visit_since_nxt == SINCE_W'(VISIT_PERIOD + VISIT_WAIT);
      visit_node_r  <= visit_want_node;
      if (visit_taken) begin
        visit_last_r <= visit_node_r;
      end
    end
  end

  assign o_visit_offer = visit_offer_r;
  assign o_visit_force = visit_force_r;
  assign o_visit_node  = visit_node_r;

`ifndef SYNTHESIS
  int moved_total;

  always_comb begin
    moved_total = 0;
    for (int node = 0; node < NUM_NODES; node++) begin
      moved_total += int'(moved_count_r[node]);
    end
  end

  a_moved_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) moved_total == $countones(moved_r));

  // Flags that have not changed since the groups were registered are found
  logic [NUM_NODES-1:0] moved_held_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moved_held_prev_r <= '0;
    end else begin
      moved_held_prev_r <= moved_held_r;
    end
  end

  a_visit_finds_held_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      moved_held_r != '0 && moved_held_prev_r == moved_held_r |-> visit_want);

  // Visits come at most one in VISIT_PERIOD cycles, and one at the latest
  // VISIT_PERIOD + VISIT_WAIT cycles of a found node after the last
  int visit_gap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || visit_taken || moved_held_r == '0) begin
      visit_gap <= 0;
    end else if (visit_want) begin
      visit_gap <= visit_gap + 1;
    end
  end

  a_visit_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) visit_taken |=> !visit_taken [* VISIT_PERIOD - 1]);

  a_visit_within_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) visit_gap <= VISIT_PERIOD + VISIT_WAIT);

  a_forced_visit_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) visit_force_r |-> visit_offer_r && !i_pick_valid);

  a_cleared_flag_was_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      moved_clear_r.valid |-> moved_r[moved_clear_r.addr]);
`endif

endmodule
