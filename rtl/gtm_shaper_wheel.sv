// Timing wheel of shaped-out queues. A placer links each node, inserted or
// migrated, into a level-zero list (its exact cycle, for nodes due within two
// windows) or a level-one slot (its window, or the farthest slot for nodes
// beyond the horizon). Level zero has one link RAM and one set of heads per
// writer, so an insert and a migrated node are placed in the same cycle, and
// each cycle both lists of that cycle are queued as expired and drained one
// node per cycle. A level-one slot is captured at the start of the window
// before its own and migrated node by node, each node placed again by its
// absolute time, so a node never leaves before its time and a late migration
// only makes it late. A node is named by the queue and a generation tag, so a
// queue can wait with both tags at once. A migrated node whose tag is no
// longer its queue's current one is stale, and it is placed due at once so
// that the queue can drop it.
module gtm_shaper_wheel
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    parameter int TIME_W = 32
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [     TIME_W-1:0] i_time,
    input  logic                   i_insert_valid,
    input  qid_t                   i_insert_qid,
    input  logic [WHEEL_TAG_W-1:0] i_insert_tag,
    input  logic [     TIME_W-1:0] i_insert_time,
    output logic                   o_insert_ready,
    output logic                   o_expire_valid,
    output qid_t                   o_expire_qid,
    output logic [WHEEL_TAG_W-1:0] o_expire_tag,
    input  logic                   i_expire_ready,
    output qid_t                   o_check_qid,
    output logic [WHEEL_TAG_W-1:0] o_check_tag,
    input  logic                   i_check_stale,
    output logic                   o_init_done
);

  // Nodes, one per queue and tag value. With 4,096 queues and TIME_W 32
  // the two level-zero link RAMs are 8,192 x 14 bits, the level-one link RAM
  // 8,192 x 46 and the expired-list RAM 8,192 x 28.
  localparam int QUEUE_W = $clog2(NUM_QUEUES);
  localparam int INDEX_W = WHEEL_TAG_W + QUEUE_W;
  localparam int NUM_INDICES = 2 ** INDEX_W;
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
  localparam int COUNT_W = INDEX_W + 1;

  typedef logic [TIME_W-1:0] time_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [LIST_W-1:0] list_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [INDEX_W-1:0] index_t;

  // Link entries. The last node of a list has last set and its next unused.
  typedef struct packed {
    logic   last;
    index_t next;
  } link0_t;

  typedef struct packed {
    logic   last;
    index_t next;
    time_t  when;
  } link1_t;

  typedef struct packed {
    logic   valid;
    index_t index;
    time_t  when;
  } request_t;

  // Head of one list, valid when the list holds a node
  typedef struct packed {
    logic   valid;
    index_t index;
  } head_t;

  // Both level-zero lists of an expired cycle, inserts first
  typedef struct packed {
    head_t inserted;
    head_t migrated;
  } expired_t;

  // Where a node goes: level zero (due now or within two windows) with its
  // list, or level one with its slot
  typedef struct packed {
    logic  due;
    logic  zero;
    list_t list;
    slot_t slot;
  } place_t;

  // Placer inputs
  request_t                      insert_r;
  request_t                      migrate_r;
  place_t                        insert_place;
  place_t                        migrate_place;
  logic                          favor_migrate_r;
  logic                          clash;
  logic                          take_insert;
  logic                          take_migrate;

  // Level zero, one set of heads and one link RAM per writer. Each set of
  // heads is kept in two halves by the list's upper bit, so that no array
  // passes the 4,096 bits that synthesis leaves in flip-flops.
  logic     [     NUM_LISTS-1:0] head0_insert_valid_r;
  index_t                        head0_insert_low_r    [ NUM_LISTS/2];
  index_t                        head0_insert_high_r   [ NUM_LISTS/2];
  logic     [     NUM_LISTS-1:0] head0_migrate_valid_r;
  index_t                        head0_migrate_low_r   [ NUM_LISTS/2];
  index_t                        head0_migrate_high_r  [ NUM_LISTS/2];
  index_t                        head0_insert_expire;
  index_t                        head0_insert_placed;
  index_t                        head0_migrate_expire;
  index_t                        head0_migrate_placed;
  logic                          write0_insert;
  logic                          write0_migrate;
  link0_t                        link0_insert;
  link0_t                        link0_migrate;
  link0_t                        link0_insert_rdata;
  link0_t                        link0_migrate_rdata;

  // Level one
  logic     [     NUM_SLOTS-1:0] head1_valid_r;
  index_t                        head1_r               [   NUM_SLOTS];
  logic                          one_from_insert;
  logic                          write1;
  index_t                        one_index;
  slot_t                         one_slot;
  link1_t                        write1_link;

  // Expiry of the lists of this cycle
  list_t                         expire_list;
  expired_t                      expire_lists;
  logic                          expire_push;

  // Expired lists: a RAM queue with a short buffer ahead of the drain
  logic                          expired_bypass;
  logic                          expired_write;
  index_t                        expired_wr_ptr_r;
  index_t                        expired_rd_ptr_r;
  logic     [       COUNT_W-1:0] expired_count_r;
  logic                          expired_read;
  logic                          expired_read_r;
  expired_t                      expired_rdata;
  logic                          buffer_room;
  expired_t                      buffer_r              [BUFFER_DEPTH];
  logic     [  BUFFER_PTR_W-1:0] buffer_wr_ptr_r;
  logic     [  BUFFER_PTR_W-1:0] buffer_rd_ptr_r;
  logic     [  BUFFER_PTR_W-1:0] buffer_second;
  logic     [BUFFER_COUNT_W-1:0] buffer_count_r;
  logic                          buffer_pop;
  expired_t                      buffer_head;
  logic                          buffer_empty;

  // Drain
  logic                          drain_read;
  index_t                        drain_addr;
  logic                          drain_side;
  logic                          drain_read_r;
  index_t                        drain_index_r;
  logic                          drain_side_r;
  link0_t                        drain_link;
  head_t                         pending_r;
  head_t                         pending_nxt;
  logic                          out_full;
  logic                          out_push;
  logic                          out_empty;
  index_t                        out_index;
  logic     [               1:0] unused_out_count;

  // Migration
  logic                          capture;
  slot_t                         capture_slot;
  logic                          capture_push;
  logic                          migrate_fifo_full;
  logic                          migrate_fifo_empty;
  logic                          migrate_fifo_pop;
  index_t                        migrate_fifo_head;
  logic     [               6:0] unused_migrate_count;
  logic                          walk_read;
  index_t                        walk_addr;
  logic                          walk_read_r;
  index_t                        walk_index_r;
  link1_t                        walk_link;
  logic                          walk_accept;

  logic                          init_done_r;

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

  // Placer. Level zero takes a node of each writer in every cycle. Level one
  // has one writer port, and a migrated node goes there only from beyond the
  // horizon, so the two take turns in the rare cycle both need it. The insert
  // port is never stalled two cycles running.
  assign clash = insert_r.valid && migrate_r.valid && !insert_place.zero && !migrate_place.zero;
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
      insert_r.index <= {i_insert_tag, i_insert_qid[QUEUE_W-1:0]};
      insert_r.when  <= i_insert_time;
    end
  end

  // Level-zero writes
  assign expire_list = i_time[LIST_W-1:0];
  assign write0_insert = take_insert && insert_place.zero;
  assign write0_migrate = take_migrate && migrate_place.zero;

  // Head reads
  assign head0_insert_expire = expire_list[LIST_W-1]
      ? head0_insert_high_r[expire_list[LIST_W-2:0]]
      : head0_insert_low_r[expire_list[LIST_W-2:0]];
  assign head0_insert_placed = insert_place.list[LIST_W-1]
      ? head0_insert_high_r[insert_place.list[LIST_W-2:0]]
      : head0_insert_low_r[insert_place.list[LIST_W-2:0]];
  assign head0_migrate_expire = expire_list[LIST_W-1]
      ? head0_migrate_high_r[expire_list[LIST_W-2:0]]
      : head0_migrate_low_r[expire_list[LIST_W-2:0]];
  assign head0_migrate_placed = migrate_place.list[LIST_W-1]
      ? head0_migrate_high_r[migrate_place.list[LIST_W-2:0]]
      : head0_migrate_low_r[migrate_place.list[LIST_W-2:0]];

  // A due node is linked ahead of the list that expires in this cycle
  always_comb begin
    if (insert_place.due) begin
      link0_insert = '{last: !head0_insert_valid_r[expire_list], next: head0_insert_expire};
    end else begin
      link0_insert = '{last: !head0_insert_valid_r[insert_place.list], next: head0_insert_placed};
    end
    if (migrate_place.due) begin
      link0_migrate = '{last: !head0_migrate_valid_r[expire_list], next: head0_migrate_expire};
    end else begin
      link0_migrate = '{
          last: !head0_migrate_valid_r[migrate_place.list],
          next: head0_migrate_placed
      };
    end
  end

  // Level-one write
  assign one_from_insert = take_insert && !insert_place.zero;
  assign write1 = one_from_insert || take_migrate && !migrate_place.zero;
  assign one_index = one_from_insert ? insert_r.index : migrate_r.index;
  assign one_slot = one_from_insert ? insert_place.slot : migrate_place.slot;
  assign write1_link = '{
          last: !head1_valid_r[one_slot],
          next: head1_r[one_slot],
          when: one_from_insert ? insert_r.when : migrate_r.when
      };

  // Lists of this cycle, with a due node of either writer at their heads
  always_comb begin
    expire_lists.inserted = '{
        valid: head0_insert_valid_r[expire_list],
        index: head0_insert_expire
    };
    expire_lists.migrated = '{
        valid: head0_migrate_valid_r[expire_list],
        index: head0_migrate_expire
    };
    if (write0_insert && insert_place.due) begin
      expire_lists.inserted = '{valid: 1'b1, index: insert_r.index};
    end
    if (write0_migrate && migrate_place.due) begin
      expire_lists.migrated = '{valid: 1'b1, index: migrate_r.index};
    end
  end

  assign expire_push = expire_lists.inserted.valid || expire_lists.migrated.valid;

  // Level-one slot of the next window, captured as this window starts. No
  // node is placed into it in this cycle, because one due in the next window
  // goes to level zero.
  assign capture = i_time[SLOT_W-1:0] == '0;
  assign capture_slot = i_time[2*SLOT_W-1:SLOT_W] + 1'b1;
  assign capture_push = capture && head1_valid_r[capture_slot];

  // Heads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head0_insert_valid_r  <= '0;
      head0_migrate_valid_r <= '0;
      head1_valid_r         <= '0;
    end else begin
      if (write0_insert && !insert_place.due) begin
        head0_insert_valid_r[insert_place.list] <= 1'b1;
      end
      if (write0_migrate && !migrate_place.due) begin
        head0_migrate_valid_r[migrate_place.list] <= 1'b1;
      end
      head0_insert_valid_r[expire_list]  <= 1'b0;
      head0_migrate_valid_r[expire_list] <= 1'b0;
      if (write1) begin
        head1_valid_r[one_slot] <= 1'b1;
      end
      if (capture) begin
        head1_valid_r[capture_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (write0_insert && !insert_place.due) begin
      if (insert_place.list[LIST_W-1]) begin
        head0_insert_high_r[insert_place.list[LIST_W-2:0]] <= insert_r.index;
      end else begin
        head0_insert_low_r[insert_place.list[LIST_W-2:0]] <= insert_r.index;
      end
    end
    if (write0_migrate && !migrate_place.due) begin
      if (migrate_place.list[LIST_W-1]) begin
        head0_migrate_high_r[migrate_place.list[LIST_W-2:0]] <= migrate_r.index;
      end else begin
        head0_migrate_low_r[migrate_place.list[LIST_W-2:0]] <= migrate_r.index;
      end
    end
    if (write1) begin
      head1_r[one_slot] <= one_index;
    end
  end

  // Level-zero links of each writer, read by the drain
  gtm_ram_1r1w #(
      .DEPTH(NUM_INDICES),
      .WIDTH($bits(link0_t))
  ) u_link0_insert (
      .i_clk  (i_clk),
      .i_re   (drain_read && !drain_side),
      .i_raddr(drain_addr),
      .o_rdata(link0_insert_rdata),
      .i_we   (write0_insert),
      .i_waddr(insert_r.index),
      .i_wdata(link0_insert)
  );

  gtm_ram_1r1w #(
      .DEPTH(NUM_INDICES),
      .WIDTH($bits(link0_t))
  ) u_link0_migrate (
      .i_clk  (i_clk),
      .i_re   (drain_read && drain_side),
      .i_raddr(drain_addr),
      .o_rdata(link0_migrate_rdata),
      .i_we   (write0_migrate),
      .i_waddr(migrate_r.index),
      .i_wdata(link0_migrate)
  );

  // Links and times of level one, read by the migration
  gtm_ram_1r1w #(
      .DEPTH(NUM_INDICES),
      .WIDTH($bits(link1_t))
  ) u_link1 (
      .i_clk  (i_clk),
      .i_re   (walk_read),
      .i_raddr(walk_addr),
      .o_rdata(walk_link),
      .i_we   (write1),
      .i_waddr(one_index),
      .i_wdata(write1_link)
  );

  // Expired lists. Each entry holds a node of its own, so the queue never
  // holds more entries than there are nodes. An entry goes straight to the
  // buffer while the RAM part is empty, and otherwise the RAM part refills
  // the buffer one entry per cycle. The buffer takes an entry read from the
  // RAM and one going straight in the same cycle, so the drain never waits
  // on the RAM while an entry is queued.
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
      .DEPTH(NUM_INDICES),
      .WIDTH($bits(expired_t))
  ) u_expired (
      .i_clk  (i_clk),
      .i_re   (expired_read),
      .i_raddr(expired_rd_ptr_r),
      .o_rdata(expired_rdata),
      .i_we   (expired_write),
      .i_waddr(expired_wr_ptr_r),
      .i_wdata(expire_lists)
  );

  // Buffer, the entry read from the RAM ahead of the one going straight in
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
      buffer_r[buffer_second] <= expire_lists;
    end
  end

  // Drain, one link read per cycle. It walks the list of inserts of an
  // entry, then its list of migrated nodes, held meanwhile as pending. A node
  // whose read finds the expiry buffer full is read again, because the RAM
  // does not hold its output. The next address comes straight from the link
  // just read, which is the only path from a RAM output to a RAM address.
  assign drain_link = drain_side_r ? link0_migrate_rdata : link0_insert_rdata;
  assign out_push   = drain_read_r && !out_full;

  always_comb begin
    drain_read = 1'b0;
    drain_addr = buffer_head.inserted.index;
    drain_side = 1'b0;
    buffer_pop = 1'b0;
    if (drain_read_r && out_full) begin
      drain_read = 1'b1;
      drain_addr = drain_index_r;
      drain_side = drain_side_r;
    end else if (drain_read_r && !drain_link.last) begin
      drain_read = 1'b1;
      drain_addr = drain_link.next;
      drain_side = drain_side_r;
    end else if (pending_r.valid) begin
      drain_read = 1'b1;
      drain_addr = pending_r.index;
      drain_side = 1'b1;
    end else if (!buffer_empty) begin
      drain_read = 1'b1;
      buffer_pop = 1'b1;
      if (!buffer_head.inserted.valid) begin
        drain_addr = buffer_head.migrated.index;
        drain_side = 1'b1;
      end
    end
  end

  // Migrated list of the entry in hand, dropped once the drain turns to it
  always_comb begin
    pending_nxt = pending_r;
    if (buffer_pop && buffer_head.inserted.valid) begin
      pending_nxt = buffer_head.migrated;
    end else if (drain_side) begin
      pending_nxt.valid = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_read_r    <= 1'b0;
      pending_r.valid <= 1'b0;
    end else begin
      drain_read_r    <= drain_read;
      pending_r.valid <= pending_nxt.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    drain_index_r   <= drain_addr;
    drain_side_r    <= drain_side;
    pending_r.index <= pending_nxt.index;
  end

  gtm_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(INDEX_W)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (out_push),
      .i_data (drain_index_r),
      .o_full (out_full),
      .i_pop  (o_expire_valid && i_expire_ready),
      .o_data (out_index),
      .o_empty(out_empty),
      .o_count(unused_out_count)
  );

  assign o_expire_valid = !out_empty;
  assign o_expire_qid   = qid_t'(out_index[QUEUE_W-1:0]);
  assign o_expire_tag   = out_index[INDEX_W-1:QUEUE_W];

  // Captured level-one slots, walked in order
  gtm_fifo #(
      .DEPTH(MIGRATE_DEPTH),
      .WIDTH(INDEX_W)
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

  // Migration walk, like the drain, into the placer's migration register.
  // The node read is checked against its queue's current tag.
  assign walk_accept = !migrate_r.valid || take_migrate;
  assign o_check_qid = qid_t'(walk_index_r[QUEUE_W-1:0]);
  assign o_check_tag = walk_index_r[INDEX_W-1:QUEUE_W];

  always_comb begin
    walk_read = 1'b0;
    walk_addr = migrate_fifo_head;
    migrate_fifo_pop = 1'b0;
    if (walk_read_r && !walk_accept) begin
      walk_read = 1'b1;
      walk_addr = walk_index_r;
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
    walk_index_r <= walk_addr;
    // A stale node is given the next cycle, where the placer finds it due
    if (walk_read_r && walk_accept) begin
      migrate_r.index <= walk_index_r;
      migrate_r.when  <= i_check_stale ? i_time + 1'b1 : walk_link.when;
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
  logic   [NUM_INDICES-1:0] held_r;
  logic   [NUM_INDICES-1:0] stale_seen_r;
  time_t                    held_when_r  [NUM_INDICES];
  index_t                   scan_r;
  index_t                   insert_index;
  time_t                    scan_overdue;
  time_t                    expire_age;

  assign insert_index = {i_insert_tag, i_insert_qid[QUEUE_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r       <= '0;
      stale_seen_r <= '0;
      scan_r       <= '0;
    end else begin
      scan_r <= scan_r + 1'b1;
      if (walk_read_r && walk_accept && i_check_stale) begin
        stale_seen_r[walk_index_r] <= 1'b1;
      end
      if (o_expire_valid && i_expire_ready) begin
        held_r[out_index]       <= 1'b0;
        stale_seen_r[out_index] <= 1'b0;
      end
      if (i_insert_valid && o_insert_ready) begin
        held_r[insert_index] <= 1'b1;
        held_when_r[insert_index] <= i_insert_time;
      end
    end
  end

  assign scan_overdue = i_time - held_when_r[scan_r];
  assign expire_age   = i_time - held_when_r[out_index];

  // Checks
  a_queues_power_of_two :
  assert property (@(posedge i_clk) NUM_QUEUES == 2 ** QUEUE_W && NUM_QUEUES <= MAX_QUEUES);

  a_insert_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_insert_valid
  ) && (!i_insert_valid || !$isunknown(
      {i_insert_qid, i_insert_tag, i_insert_time}
  )));

  a_insert_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_insert_valid |-> int'(i_insert_qid) < NUM_QUEUES);

  a_insert_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_insert_valid && !o_insert_ready |=> i_insert_valid && $stable(
      {i_insert_qid, i_insert_tag, i_insert_time}
  ));

  a_insert_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_insert_valid && o_insert_ready |-> !held_r[insert_index]);

  a_insert_in_horizon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_insert_valid |-> time_t'(i_insert_time - i_time) < time_t'(2 ** (TIME_W - 2))
      || time_t'(i_insert_time - i_time) >= time_t'(2 ** (TIME_W - 1)));

  a_insert_stall_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_insert_ready |=> o_insert_ready);

  a_expire_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_expire_valid |-> held_r[out_index]);

  a_expire_not_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_expire_valid && !stale_seen_r[out_index] |-> !expire_age[TIME_W-1]);

  a_check_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_read_r |-> !$isunknown(i_check_stale));

  a_expire_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_expire_valid && !i_expire_ready |=> o_expire_valid && $stable(
      {o_expire_qid, o_expire_tag}
  ));

  a_node_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r[scan_r] |-> scan_overdue[TIME_W-1] || scan_overdue < time_t'(2 ** (TIME_W - 2)));

  a_list_not_expiring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (write0_insert && !insert_place.due |-> insert_place.list != expire_list)
      and (write0_migrate && !migrate_place.due |-> migrate_place.list != expire_list));

  a_slot_not_captured :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write1 && capture |-> one_slot != capture_slot);

  a_one_node_in_level_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(take_insert && take_migrate && !insert_place.zero && !migrate_place.zero));

  a_pending_after_inserts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r.valid |-> !drain_side_r);

  a_expired_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      expired_write |-> int'(expired_count_r) < NUM_INDICES);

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
