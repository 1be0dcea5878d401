// Timing wheel of shaped-out queues. A placer links each node, inserted or
// migrated, into a level-zero list (its exact cycle, for nodes due within two
// windows) or a level-one slot (its window, or the farthest slot for nodes
// beyond the horizon), one node per level and cycle. Each cycle the
// level-zero list of that cycle is queued as expired, and a drain walks the
// expired lists one node per cycle onto the expiry port. A level-one slot is
// captured at the start of the window before its own and migrated node by
// node, each node placed again by its absolute time, so a node never leaves
// before its time and a late migration only makes it late.
module gtm_shaper_wheel
  import gtm_pkg::*;
#(
    parameter int TIME_W = 32
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [TIME_W-1:0] i_time,
    input  logic              i_insert_valid,
    input  qid_t              i_insert_qid,
    input  logic [TIME_W-1:0] i_insert_time,
    output logic              o_insert_ready,
    output logic              o_expire_valid,
    output qid_t              o_expire_qid,
    input  logic              i_expire_ready,
    output logic              o_init_done
);

  localparam int SLOT_W = 8;
  localparam int NUM_SLOTS = 2 ** SLOT_W;
  // Level zero holds two turns of its 256 slots, so a list is named by the
  // low nine bits of its cycle.
  localparam int LIST_W = SLOT_W + 1;
  localparam int NUM_LISTS = 2 ** LIST_W;
  localparam int WINDOW_W = TIME_W - SLOT_W;
  localparam int MIGRATE_DEPTH = 64;
  localparam int BUFFER_DEPTH = 4;
  localparam int BUFFER_PTR_W = $clog2(BUFFER_DEPTH);
  localparam int BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int OUT_DEPTH = 2;
  localparam int COUNT_W = QID_W + 1;

  typedef logic [TIME_W-1:0] time_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [LIST_W-1:0] list_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // Link entries. The last node of a list has last set and its next unused.
  typedef struct packed {
    logic last;
    qid_t next;
  } link0_t;

  typedef struct packed {
    logic  last;
    qid_t  next;
    time_t when;
  } link1_t;

  typedef struct packed {
    logic  valid;
    qid_t  qid;
    time_t when;
  } entry_t;

  // Where a node goes: level zero (due now or within two windows) with its
  // list, or level one with its slot
  typedef struct packed {
    logic  due;
    logic  zero;
    list_t list;
    slot_t slot;
  } place_t;

  // Slot heads
  logic   [     NUM_LISTS-1:0] head0_valid_r;
  qid_t                        head0_even_r         [   NUM_SLOTS];
  qid_t                        head0_odd_r          [   NUM_SLOTS];
  qid_t                        zero_head;
  qid_t                        expire_list_head;
  logic   [     NUM_SLOTS-1:0] head1_valid_r;
  qid_t                        head1_r              [   NUM_SLOTS];

  // Placer
  entry_t                      insert_r;
  entry_t                      migrate_r;
  logic                        favor_migrate_r;
  place_t                      insert_place;
  place_t                      migrate_place;
  logic                        clash;
  logic                        take_insert;
  logic                        take_migrate;
  logic                        zero_from_insert;
  logic                        one_from_insert;
  qid_t                        zero_qid;
  list_t                       zero_list;
  logic                        zero_due;
  qid_t                        one_qid;
  time_t                       one_when;
  slot_t                       one_slot;
  logic                        write0;
  link0_t                      write0_link;
  logic                        write1;
  link1_t                      write1_link;

  // Expiry of the list of this cycle
  list_t                       expire_list;
  logic                        expire_push;
  qid_t                        expire_head;

  // Expired lists: a RAM queue with a short buffer ahead of the drain
  logic                        expired_bypass;
  logic                        expired_write;
  qid_t                        expired_wr_ptr_r;
  qid_t                        expired_rd_ptr_r;
  logic   [       COUNT_W-1:0] expired_count_r;
  logic                        expired_read;
  logic                        expired_read_r;
  qid_t                        expired_rdata;
  logic                        buffer_room;
  qid_t                        buffer_r             [BUFFER_DEPTH];
  logic   [  BUFFER_PTR_W-1:0] buffer_wr_ptr_r;
  logic   [  BUFFER_PTR_W-1:0] buffer_rd_ptr_r;
  logic   [  BUFFER_PTR_W-1:0] buffer_second;
  logic   [BUFFER_COUNT_W-1:0] buffer_count_r;
  logic                        buffer_pop;
  qid_t                        buffer_head;
  logic                        buffer_empty;

  // Drain
  logic                        drain_read;
  qid_t                        drain_addr;
  logic                        drain_read_r;
  qid_t                        drain_qid_r;
  link0_t                      drain_link;
  logic                        out_full;
  logic                        out_push;
  logic                        out_empty;
  logic   [               1:0] unused_out_count;

  // Migration
  logic                        capture;
  slot_t                       capture_slot;
  logic                        capture_push;
  logic                        migrate_fifo_full;
  logic                        migrate_fifo_empty;
  logic                        migrate_fifo_pop;
  qid_t                        migrate_fifo_head;
  logic   [               6:0] unused_migrate_count;
  logic                        walk_read;
  qid_t                        walk_addr;
  logic                        walk_read_r;
  qid_t                        walk_qid_r;
  link1_t                      walk_link;
  logic                        walk_accept;

  logic                        init_done_r;

  // Where a node goes. A time at or before this cycle is due now, since
  // nothing is inserted more than 2^(TIME_W-2) cycles ahead. A node due
  // within this window or the next is linked by its cycle, one up to 256
  // windows ahead by its window, and any later one into the farthest slot.
  function automatic place_t place_of(time_t when, time_t now);
    time_t   ahead;
    window_t windows;
    place_t  place;
    ahead = when - now;
    windows = when[TIME_W-1:SLOT_W] - now[TIME_W-1:SLOT_W];
    place.due = ahead == '0 || ahead[TIME_W-1];
    place.zero = place.due || windows <= window_t'(1);
    place.list = when[LIST_W-1:0];
    if ({1'b0, windows} > (WINDOW_W + 1)'(NUM_SLOTS)) begin
      place.slot = now[2*SLOT_W-1:SLOT_W];
    end else begin
      place.slot = when[2*SLOT_W-1:SLOT_W];
    end
    return place;
  endfunction

  assign insert_place = place_of(insert_r.when, i_time);
  assign migrate_place = place_of(migrate_r.when, i_time);

  // Placer. Each level takes one node per cycle, so the insert and the
  // migrated node are placed together when they go to different levels and
  // take turns for one level. The insert port is never stalled two cycles
  // running.
  assign clash = insert_r.valid && migrate_r.valid && insert_place.zero == migrate_place.zero;
  assign take_insert = insert_r.valid && (!clash || !favor_migrate_r);
  assign take_migrate = migrate_r.valid && (!clash || favor_migrate_r);
  assign o_insert_ready = !insert_r.valid || take_insert;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      insert_r.valid  <= 1'b0;
      favor_migrate_r <= 1'b0;
    end else begin
      if (o_insert_ready) begin
        insert_r.valid <= i_insert_valid;
      end
      if (clash) begin
        favor_migrate_r <= !favor_migrate_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_insert_ready && i_insert_valid) begin
      insert_r.qid  <= i_insert_qid;
      insert_r.when <= i_insert_time;
    end
  end

  // Node of each level
  assign zero_from_insert = take_insert && insert_place.zero;
  assign one_from_insert = take_insert && !insert_place.zero;
  assign write0 = zero_from_insert || take_migrate && migrate_place.zero;
  assign write1 = one_from_insert || take_migrate && !migrate_place.zero;
  assign zero_qid = zero_from_insert ? insert_r.qid : migrate_r.qid;
  assign zero_list = zero_from_insert ? insert_place.list : migrate_place.list;
  assign zero_due = zero_from_insert ? insert_place.due : take_migrate && migrate_place.due;
  assign one_qid = one_from_insert ? insert_r.qid : migrate_r.qid;
  assign one_when = one_from_insert ? insert_r.when : migrate_r.when;
  assign one_slot = one_from_insert ? insert_place.slot : migrate_place.slot;
  assign expire_list = i_time[LIST_W-1:0];

  // Level-zero heads in two halves by the ninth bit of the list, each small
  // enough to stay in flip-flops
  assign zero_head = zero_list[SLOT_W] ? head0_odd_r[zero_list[SLOT_W-1:0]]
      : head0_even_r[zero_list[SLOT_W-1:0]];
  assign expire_list_head = expire_list[SLOT_W] ? head0_odd_r[expire_list[SLOT_W-1:0]]
      : head0_even_r[expire_list[SLOT_W-1:0]];

  // A due node is linked ahead of the list that expires in this cycle
  always_comb begin
    if (zero_due) begin
      write0_link = '{last: !head0_valid_r[expire_list], next: expire_list_head};
    end else begin
      write0_link = '{last: !head0_valid_r[zero_list], next: zero_head};
    end
    write1_link = '{last: !head1_valid_r[one_slot], next: head1_r[one_slot], when: one_when};
  end

  assign expire_push = head0_valid_r[expire_list] || zero_due;
  assign expire_head = zero_due ? zero_qid : expire_list_head;

  // Level-one slot of the next window, captured as this window starts. No
  // node is placed into it in this cycle, because one due in the next window
  // goes to level zero.
  assign capture = i_time[SLOT_W-1:0] == '0;
  assign capture_slot = i_time[2*SLOT_W-1:SLOT_W] + 1'b1;
  assign capture_push = capture && head1_valid_r[capture_slot];

  // Heads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head0_valid_r <= '0;
      head1_valid_r <= '0;
    end else begin
      if (write0 && !zero_due) begin
        head0_valid_r[zero_list] <= 1'b1;
      end
      head0_valid_r[expire_list] <= 1'b0;
      if (write1) begin
        head1_valid_r[one_slot] <= 1'b1;
      end
      if (capture) begin
        head1_valid_r[capture_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (write0 && !zero_due) begin
      if (zero_list[SLOT_W]) begin
        head0_odd_r[zero_list[SLOT_W-1:0]] <= zero_qid;
      end else begin
        head0_even_r[zero_list[SLOT_W-1:0]] <= zero_qid;
      end
    end
    if (write1) begin
      head1_r[one_slot] <= one_qid;
    end
  end

  // Links of level zero, read by the drain
  gtm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH($bits(link0_t))
  ) u_link0 (
      .i_clk  (i_clk),
      .i_re   (drain_read),
      .i_raddr(drain_addr),
      .o_rdata(drain_link),
      .i_we   (write0),
      .i_waddr(zero_qid),
      .i_wdata(write0_link)
  );

  // Links and times of level one, read by the migration
  gtm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH($bits(link1_t))
  ) u_link1 (
      .i_clk  (i_clk),
      .i_re   (walk_read),
      .i_raddr(walk_addr),
      .o_rdata(walk_link),
      .i_we   (write1),
      .i_waddr(one_qid),
      .i_wdata(write1_link)
  );

  // Expired lists. Each holds a node of its own, so the queue never holds
  // more lists than there are queues. A list goes straight to the buffer
  // while the RAM part is empty, and otherwise the RAM part refills the
  // buffer one list per cycle. The buffer takes a list read from the RAM and
  // a list going straight in the same cycle, so the drain never waits on the
  // RAM while a list is queued.
  assign buffer_room = 32'(buffer_count_r) + 32'(expired_read_r) < BUFFER_DEPTH;
  assign expired_bypass = expire_push && expired_count_r == '0 && buffer_room;
  assign expired_write = expire_push && !expired_bypass;
  assign expired_read = expired_count_r != '0 && buffer_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expired_wr_ptr_r <= '0;
      expired_rd_ptr_r <= '0;
      expired_count_r  <= '0;
      expired_read_r   <= 1'b0;
    end else begin
      expired_read_r <= expired_read;
      if (expired_write) begin
        expired_wr_ptr_r <= expired_wr_ptr_r + 1'b1;
      end
      if (expired_read) begin
        expired_rd_ptr_r <= expired_rd_ptr_r + 1'b1;
      end
      expired_count_r <= expired_count_r + COUNT_W'(expired_write) - COUNT_W'(expired_read);
    end
  end

  gtm_ram_1r1w #(
      .DEPTH(MAX_QUEUES),
      .WIDTH(QID_W)
  ) u_expired (
      .i_clk  (i_clk),
      .i_re   (expired_read),
      .i_raddr(expired_rd_ptr_r),
      .o_rdata(expired_rdata),
      .i_we   (expired_write),
      .i_waddr(expired_wr_ptr_r),
      .i_wdata(expire_head)
  );

  // Buffer, the list read from the RAM ahead of the one going straight in
  assign buffer_second = buffer_wr_ptr_r + BUFFER_PTR_W'(expired_read_r);
  assign buffer_head   = buffer_r[buffer_rd_ptr_r];
  assign buffer_empty  = buffer_count_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_wr_ptr_r <= '0;
      buffer_rd_ptr_r <= '0;
      buffer_count_r  <= '0;
    end else begin
      buffer_wr_ptr_r <= buffer_wr_ptr_r + BUFFER_PTR_W'(expired_read_r)
          + BUFFER_PTR_W'(expired_bypass);
      buffer_rd_ptr_r <= buffer_rd_ptr_r + BUFFER_PTR_W'(buffer_pop);
      buffer_count_r <= buffer_count_r + BUFFER_COUNT_W'(expired_read_r)
          + BUFFER_COUNT_W'(expired_bypass) - BUFFER_COUNT_W'(buffer_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (expired_read_r) begin
      buffer_r[buffer_wr_ptr_r] <= expired_rdata;
    end
    if (expired_bypass) begin
      buffer_r[buffer_second] <= expire_head;
    end
  end

  // Drain, one link read per cycle. A node whose read finds the expiry
  // buffer full is read again, because the RAM does not hold its output.
  // The next address comes straight from the link just read, which is the
  // only path from a RAM output to a RAM address here.
  assign out_push = drain_read_r && !out_full;

  always_comb begin
    drain_read = 1'b0;
    drain_addr = buffer_head;
    buffer_pop = 1'b0;
    if (drain_read_r && out_full) begin
      drain_read = 1'b1;
      drain_addr = drain_qid_r;
    end else if (drain_read_r && !drain_link.last) begin
      drain_read = 1'b1;
      drain_addr = drain_link.next;
    end else if (!buffer_empty) begin
      drain_read = 1'b1;
      buffer_pop = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_read_r <= 1'b0;
    end else begin
      drain_read_r <= drain_read;
    end
  end

  always_ff @(posedge i_clk) begin
    drain_qid_r <= drain_addr;
  end

  gtm_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(QID_W)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (out_push),
      .i_data (drain_qid_r),
      .o_full (out_full),
      .i_pop  (o_expire_valid && i_expire_ready),
      .o_data (o_expire_qid),
      .o_empty(out_empty),
      .o_count(unused_out_count)
  );

  assign o_expire_valid = !out_empty;

  // Captured level-one slots, walked in order
  gtm_fifo #(
      .DEPTH(MIGRATE_DEPTH),
      .WIDTH(QID_W)
  ) u_migrate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (capture_push),
      .i_data (head1_r[capture_slot]),
      .o_full (migrate_fifo_full),
      .i_pop  (migrate_fifo_pop),
      .o_data (migrate_fifo_head),
      .o_empty(migrate_fifo_empty),
      .o_count(unused_migrate_count)
  );

  // Migration walk, like the drain, into the placer's migration register
  assign walk_accept = !migrate_r.valid || take_migrate;

  always_comb begin
    walk_read = 1'b0;
    walk_addr = migrate_fifo_head;
    migrate_fifo_pop = 1'b0;
    if (walk_read_r && !walk_accept) begin
      walk_read = 1'b1;
      walk_addr = walk_qid_r;
    end else if (walk_read_r && !walk_link.last) begin
      walk_read = 1'b1;
      walk_addr = walk_link.next;
    end else if (!migrate_fifo_empty) begin
      walk_read = 1'b1;
      migrate_fifo_pop = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_read_r     <= 1'b0;
      migrate_r.valid <= 1'b0;
    end else begin
      walk_read_r <= walk_read;
      if (walk_accept) begin
        migrate_r.valid <= walk_read_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    walk_qid_r <= walk_addr;
    if (walk_read_r && walk_accept) begin
      migrate_r.qid  <= walk_qid_r;
      migrate_r.when <= walk_link.when;
    end
  end

  // Nothing to clear: every list starts from a reset valid bit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= 1'b1;
    end
  end

  assign o_init_done = init_done_r;

`ifndef SYNTHESIS
  // Shadow of the nodes held, for the checks only
  logic  [MAX_QUEUES-1:0] held_r;
  time_t                  held_when_r  [MAX_QUEUES];
  qid_t                   scan_r;
  time_t                  scan_overdue;
  time_t                  expire_age;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      scan_r <= '0;
    end else begin
      scan_r <= scan_r + 1'b1;
      if (o_expire_valid && i_expire_ready) begin
        held_r[o_expire_qid] <= 1'b0;
      end
      if (i_insert_valid && o_insert_ready) begin
        held_r[i_insert_qid] <= 1'b1;
        held_when_r[i_insert_qid] <= i_insert_time;
      end
    end
  end

  assign scan_overdue = i_time - held_when_r[scan_r];
  assign expire_age   = i_time - held_when_r[o_expire_qid];

  // Checks
  a_insert_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_insert_valid
  ) && (!i_insert_valid || !$isunknown(
      {i_insert_qid, i_insert_time}
  )));

  a_insert_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_insert_valid && !o_insert_ready |=> i_insert_valid && $stable(
      {i_insert_qid, i_insert_time}
  ));

  a_insert_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_insert_valid && o_insert_ready |-> !held_r[i_insert_qid]);

  a_insert_in_horizon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_insert_valid |-> time_t'(i_insert_time - i_time) < time_t'(2 ** (TIME_W - 2))
      || time_t'(i_insert_time - i_time) >= time_t'(2 ** (TIME_W - 1)));

  a_insert_stall_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_insert_ready |=> o_insert_ready);

  a_expire_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_expire_valid |-> held_r[o_expire_qid]);

  a_expire_not_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_expire_valid |-> !expire_age[TIME_W-1]);

  a_expire_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_expire_valid && !i_expire_ready |=> o_expire_valid && $stable(
      o_expire_qid
  ));

  a_node_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r[scan_r] |-> scan_overdue[TIME_W-1] || scan_overdue < time_t'(2 ** (TIME_W - 2)));

  a_list_not_expiring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write0 && !zero_due |-> zero_list != expire_list);

  a_slot_not_captured :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write1 && capture |-> one_slot != capture_slot);

  a_placed_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write1 |-> (one_from_insert ? !insert_place.zero : !migrate_place.zero));

  a_one_node_per_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(take_insert && take_migrate && insert_place.zero == migrate_place.zero));

  a_expired_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      expired_write |-> int'(expired_count_r) < MAX_QUEUES);

  a_migrate_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture_push |-> !migrate_fifo_full);

  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(buffer_count_r) + int'(expired_read_r) + int'(expired_bypass) <= BUFFER_DEPTH);

  a_time_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> i_time == time_t'($past(
      i_time
  ) + 1'b1));

  a_time_wide_enough :
  assert property (@(posedge i_clk) TIME_W >= 16 && TIME_W <= 32);
`endif

endmodule
