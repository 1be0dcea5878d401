// Timing wheel of shaped-out queues. A placer takes one node per cycle, from
// the insert port or from the migration of a level-one slot, and links it into
// a level-zero list (its exact cycle, for nodes due within two windows) or a
// level-one slot (its window, or the farthest slot for nodes beyond the
// horizon). Each cycle the level-zero list of that cycle is queued as expired,
// and a drain walks the expired lists one node per cycle onto the expiry port.
// A level-one slot is captured at the start of the window before its own and
// migrated node by node, each node placed again by its absolute time, so a
// node never leaves before its time and a late migration only makes it late.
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

  // Slot heads
  logic    [     NUM_LISTS-1:0] head0_valid_r;
  qid_t                         head0_r              [   NUM_LISTS];
  logic    [     NUM_SLOTS-1:0] head1_valid_r;
  qid_t                         head1_r              [   NUM_SLOTS];

  // Placer
  entry_t                       insert_r;
  entry_t                       migrate_r;
  logic                         favor_migrate_r;
  logic                         take_insert;
  logic                         take_migrate;
  entry_t                       place;
  time_t                        place_ahead;
  window_t                      place_windows;
  logic                         place_due;
  logic                         place_near;
  logic                         place_far;
  list_t                        place_list;
  slot_t                        place_slot;
  logic                         write0;
  qid_t                         write0_qid;
  link0_t                       write0_link;
  logic                         write1;
  link1_t                       write1_link;

  // Expiry of the list of this cycle
  list_t                        expire_list;
  logic                         expire_push;
  qid_t                         expire_head;

  // Expired lists: a RAM queue with a short buffer ahead of the drain
  logic                         expired_bypass;
  logic                         expired_write;
  qid_t                         expired_wr_ptr_r;
  qid_t                         expired_rd_ptr_r;
  logic    [       COUNT_W-1:0] expired_count_r;
  logic                         expired_read;
  logic                         expired_read_r;
  qid_t                         expired_rdata;
  logic                         buffer_room;
  qid_t                         buffer_r             [BUFFER_DEPTH];
  logic    [  BUFFER_PTR_W-1:0] buffer_wr_ptr_r;
  logic    [  BUFFER_PTR_W-1:0] buffer_rd_ptr_r;
  logic    [  BUFFER_PTR_W-1:0] buffer_second;
  logic    [BUFFER_COUNT_W-1:0] buffer_count_r;
  logic                         buffer_pop;
  qid_t                         buffer_head;
  logic                         buffer_empty;

  // Drain
  logic                         drain_read;
  qid_t                         drain_addr;
  logic                         drain_read_r;
  qid_t                         drain_qid_r;
  link0_t                       drain_link;
  logic                         out_full;
  logic                         out_push;
  logic                         out_empty;
  logic    [               1:0] unused_out_count;

  // Migration
  logic                         capture;
  slot_t                        capture_slot;
  logic                         capture_push;
  logic                         migrate_fifo_full;
  logic                         migrate_fifo_empty;
  logic                         migrate_fifo_pop;
  qid_t                         migrate_fifo_head;
  logic    [               6:0] unused_migrate_count;
  logic                         walk_read;
  qid_t                         walk_addr;
  logic                         walk_read_r;
  qid_t                         walk_qid_r;
  link1_t                       walk_link;
  logic                         walk_accept;

  logic                         init_done_r;

  // Placer. The insert register and the migration register take turns when
  // both hold a node, so the insert port is never stalled two cycles running.
  assign take_insert = insert_r.valid && (!migrate_r.valid || !favor_migrate_r);
  assign take_migrate = migrate_r.valid && !take_insert;
  assign place = take_insert ? insert_r : migrate_r;
  assign o_insert_ready = !insert_r.valid || take_insert;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      insert_r.valid  <= 1'b0;
      favor_migrate_r <= 1'b0;
    end else begin
      if (o_insert_ready) begin
        insert_r.valid <= i_insert_valid;
      end
      if (insert_r.valid && migrate_r.valid) begin
        favor_migrate_r <= take_insert;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_insert_ready && i_insert_valid) begin
      insert_r.qid  <= i_insert_qid;
      insert_r.when <= i_insert_time;
    end
  end

  // Where the node goes. A time at or before this cycle is due now, since
  // nothing is inserted more than 2^(TIME_W-2) cycles ahead. A node due
  // within this window or the next is linked by its cycle, one up to 256
  // windows ahead by its window, and any later one into the farthest slot.
  assign place_ahead = place.when - i_time;
  assign place_windows = place.when[TIME_W-1:SLOT_W] - i_time[TIME_W-1:SLOT_W];
  assign place_due = place_ahead == '0 || place_ahead[TIME_W-1];
  assign place_near = place_windows <= window_t'(1);
  assign place_far = {1'b0, place_windows} > (WINDOW_W + 1)'(NUM_SLOTS);
  assign place_list = place.when[LIST_W-1:0];
  assign place_slot = place_far ? i_time[2*SLOT_W-1:SLOT_W] : place.when[2*SLOT_W-1:SLOT_W];
  assign expire_list = i_time[LIST_W-1:0];

  // A due node is linked ahead of the list that expires in this cycle
  always_comb begin
    write0 = 1'b0;
    write1 = 1'b0;
    write0_qid = place.qid;
    write0_link = '{last: !head0_valid_r[place_list], next: head0_r[place_list]};
    write1_link = '{
        last: !head1_valid_r[place_slot],
        next: head1_r[place_slot],
        when: place.when
    };
    if (place.valid) begin
      if (place_due) begin
        write0 = 1'b1;
        write0_link = '{last: !head0_valid_r[expire_list], next: head0_r[expire_list]};
      end else if (place_near) begin
        write0 = 1'b1;
      end else begin
        write1 = 1'b1;
      end
    end
  end

  assign expire_push = head0_valid_r[expire_list] || (write0 && place_due);
  assign expire_head = write0 && place_due ? place.qid : head0_r[expire_list];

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
      if (write0 && !place_due) begin
        head0_valid_r[place_list] <= 1'b1;
      end
      head0_valid_r[expire_list] <= 1'b0;
      if (write1) begin
        head1_valid_r[place_slot] <= 1'b1;
      end
      if (capture) begin
        head1_valid_r[capture_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (write0 && !place_due) begin
      head0_r[place_list] <= place.qid;
    end
    if (write1) begin
      head1_r[place_slot] <= place.qid;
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
      .i_waddr(write0_qid),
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
      .i_waddr(place.qid),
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

  a_placed_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write1 |-> !place_near && !place_due);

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
