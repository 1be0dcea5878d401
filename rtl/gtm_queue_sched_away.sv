// Membership of the class lists, and the queues out of them. The update
// sends a shaped queue out, in flight until its bucket replies or in the
// wheel until its entry expires, and the reply or expiry brings it back
// through the return lane of the activation path. An activation that finds
// its queue out is remembered until then. The open reply or the expiry of a queue with
// nothing pending ends its flight here instead. This block also files the
// queues in the wheel and marks the buckets of those it returns as open.
// Every bucket operation of a queue takes its next count, and a reply is
// taken only with the count of the queue's newest operation.
module gtm_queue_sched_away
  import gtm_pkg::*;
#(
    parameter  int NUM_QUEUES  = 4096,
    parameter  int TIME_W      = 32,
    parameter  int SOON_WAIT_W = 4,
    parameter  int NEXT_W      = 5,
    localparam int QADDR_W     = $clog2(NUM_QUEUES)
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [TIME_W-1:0] i_time,

    // Membership changes
    input logic i_append,
    input logic [QADDR_W-1:0] i_append_addr,
    input logic i_upd_leave,
    input qid_t i_upd_qid,

    // Membership and flags looked up
    input  logic [   QADDR_W-1:0] i_qcfg_addr,
    output logic                  o_qcfg_listed,
    input  logic                  i_act_valid,
    input  logic [   QADDR_W-1:0] i_act_addr,
    output logic                  o_act_listed,
    input  logic                  i_act_read_valid,
    input  logic [   QADDR_W-1:0] i_act_read_addr,
    output logic                  o_act_read_listed,
    output logic                  o_act_read_away,
    input  logic [   QADDR_W-1:0] i_ret_read_addr,
    output logic                  o_ret_read_listed,
    output logic                  o_ret_read_pending,

    // Queue sent out by the update
    input  logic                   i_upd_away,
    input  logic                   i_upd_void_leave,
    input  logic                   i_upd_park,
    input  logic                   i_upd_parks,
    input  logic                   i_upd_serve_park,
    input  logic                   i_upd_later,
    // Bucket operation of the update, and the count it takes
    input  logic                   i_op_valid,
    output logic [SHAPER_OP_COUNT_W-1:0] o_op_count,
    input  logic                   i_peek_more,
    input  logic [SOON_WAIT_W-1:0] i_open_wait,
    input  logic [     NEXT_W-1:0] i_next_wait,
    input  logic [     NEXT_W-1:0] i_later_wait,
    output logic                   o_upd_opening,

    // Queue back through the return lane, activation absorbed, or created
    input logic i_ret_pop,
    input logic [QADDR_W-1:0] i_ret_addr,
    input logic i_act_absorb,
    input logic i_qcfg_create,
    input logic [QADDR_W-1:0] i_qcfg_create_addr,

    // Queues coming back, taken by the activation path
    input  logic i_rejoin_load,
    output logic o_rejoin_empty,
    output qid_t o_rejoin_qid,
    output logic o_rejoin_front,
    output logic o_rejoin_wheel,
    output logic o_replies_backed_up,

    // Bucket replies for queues in flight, and refreshes after a cut wait
    input  logic              i_open_valid,
    input  qid_t              i_open_qid,
    input  logic              i_open_front,
    input  logic [SHAPER_OP_COUNT_W-1:0] i_open_count,
    input  logic              i_open_later,
    input  logic [TIME_W-1:0] i_open_time,
    input  logic              i_closed_valid,
    input  qid_t              i_closed_qid,
    input  logic [SHAPER_OP_COUNT_W-1:0] i_closed_count,
    input  logic [TIME_W-1:0] i_closed_time,
    input  logic              i_closed_cut,
    output logic              o_refresh_valid,
    output qid_t              o_refresh_qid,
    output logic [SHAPER_OP_COUNT_W-1:0] o_refresh_count,
    input  logic              i_refresh_ready,

    // Setting of a queue bucket, as it completes
    input logic i_set_done,
    input qid_t i_set_qid,

    // Timing wheel
    output logic                   o_insert_valid,
    output qid_t                   o_insert_qid,
    output logic [WHEEL_TAG_W-1:0] o_insert_tag,
    output logic [     TIME_W-1:0] o_insert_time,
    input  logic                   i_insert_ready,
    input  logic                   i_expire_valid,
    input  qid_t                   i_expire_qid,
    input  logic [WHEEL_TAG_W-1:0] i_expire_tag,
    output logic                   o_expire_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  qid_t                   i_check_qid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [WHEEL_TAG_W-1:0] i_check_tag,
    output logic                   o_check_stale,

    // Bucket of a queue back from the wheel, open from the next cycle on
    output logic o_opened_valid,
    output qid_t o_opened_qid
);

  // Queues coming back and queues going to the wheel wait here. Picks stop
  // while either holds more than its limit, which leaves room for every
  // bucket reply still in the pipeline.
  localparam int REJOIN_DEPTH = 32;
  localparam int REJOIN_LIMIT = 16;
  localparam int INSERT_DEPTH = 16;
  localparam int INSERT_LIMIT = 1;
  // A queue is filed in the wheel this many cycles ahead of its open cycle:
  // the wheel returns an entry at least 3 cycles after its time, and the
  // first update that can serve a returned queue comes 5 cycles after its
  // expiry (rejoin FIFO, flag read, append, pick, update). Its bucket is
  // marked open two cycles before that update. A longer lead lets that
  // update come before the open cycle, where it is voided a second time.
  localparam int WHEEL_RETURN = 3;
  localparam int REJOIN_LEAD = WHEEL_RETURN + 5;
  localparam int OPEN_MARK_DELAY = REJOIN_LEAD - WHEEL_RETURN - 2;
  localparam int PARK_DEPTH = 4;
  localparam int PARK_LIMIT = 1;
  localparam int OPEN_DEPTH = 16;
  localparam int OPEN_LIMIT = 1;

  typedef logic [QADDR_W-1:0] qaddr_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [SHAPER_OP_COUNT_W-1:0] count_t;

  typedef struct packed {
    qid_t                   qid;
    logic [WHEEL_TAG_W-1:0] tag;
    logic [TIME_W-1:0]      time_at;
  } insert_t;

  typedef struct packed {
    qid_t qid;
    logic front;
    logic wheel;
  } rejoin_t;

  typedef struct packed {
    logic valid;
    qid_t qid;
  } open_mark_t;

  qaddr_t upd_addr;

  // Membership, one toggle per writer
  logic [NUM_QUEUES-1:0] append_tog_r;
  logic [NUM_QUEUES-1:0] leave_tog_r;

  // Queues out of their lists. Every flag below stays in flip-flops, because
  // each is read in the cycle in which its queue number arrives, where a RAM
  // behind the wrappers answers one cycle later, and because more queues
  // read or write it in one cycle than such a RAM has ports.
  // In flight or in the wheel, read for both replies and the activation stage
  logic [NUM_QUEUES-1:0] away_r;
  // In the wheel, read for both replies and the bucket setting
  logic [NUM_QUEUES-1:0] wheel_r;
  // Holds packets, written by the update, the activation stage and a create
  logic [NUM_QUEUES-1:0] pending_r;
  // Wait cut short, which the expiry's ready needs in its own cycle
  logic [NUM_QUEUES-1:0] cut_r;
  // Back to the front, read for the expiry and a setting's return
  logic [NUM_QUEUES-1:0] front_r;
  // Tag of the current wheel entry, read for the expiry, a closed reply and a
  // park
  logic [NUM_QUEUES-1:0][WHEEL_TAG_W-1:0] tag_r;
  // Stale entry out, which a setting's return needs in its own cycle. With
  // one tag bit this is the count of stale entries, which can be 0 or 1.
  logic [NUM_QUEUES-1:0] stale_r;
  // Setting held until the stale entry is dropped, read for the expiry
  logic [NUM_QUEUES-1:0] set_held_r;
  // Filed at an open cycle foreseen before its charge, read for the expiry
  logic [NUM_QUEUES-1:0] foreseen_r;
  // Waits for a bucket reply, read for both replies and the bucket setting
  logic [NUM_QUEUES-1:0] flight_r;
  // Count of the newest bucket operation, read for the update, both replies
  // and the refresh
  logic [NUM_QUEUES-1:0][SHAPER_OP_COUNT_W-1:0] count_r;
  logic upd_step;
  logic refresh_step;
  logic open_current;
  logic closed_current;
  logic open_claim;
  logic set_fly;
  logic set_back;
  qid_t back_qid;
  logic expire_current;
  logic stale_drop;
  logic stale_take;
  logic set_in_wheel;
  logic set_free;
  logic set_now;
  logic set_hold;
  logic release_ok;
  logic set_release;
  logic set_refile;
  qaddr_t refile_qid;
  logic set_rejoin_valid_r;
  qid_t set_rejoin_qid_r;
  logic set_later_valid_r;
  qid_t set_later_qid_r;
  logic set_push;
  logic open_take;
  logic open_file;
  logic open_now;
  logic open_seen;
  logic open_done;
  logic expire_seen;
  logic expire_done;
  logic closed_take;
  logic expire_take;
  logic expire_rejoin;
  logic rejoin_push;
  rejoin_t rejoin_push_data;
  logic rejoin_full;
  logic rejoin_empty;
  logic [$clog2(REJOIN_DEPTH+1)-1:0] rejoin_count;
  rejoin_t rejoin_head;
  logic insert_full;
  logic insert_empty;
  logic [$clog2(INSERT_DEPTH+1)-1:0] insert_count;
  insert_t insert_head;
  logic [TIME_W-1:0] insert_push_time;
  open_mark_t open_mark_r[1:OPEN_MARK_DELAY+1];
  logic [TIME_W-1:0] park_time;
  logic park_full;
  logic park_empty;
  logic [$clog2(PARK_DEPTH+1)-1:0] park_count;
  insert_t park_head;
  logic open_full;
  logic open_empty;
  logic [$clog2(OPEN_DEPTH+1)-1:0] open_count;
  insert_t open_head;

  assign upd_addr = qaddr_t'(i_upd_qid);

  // Membership
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      append_tog_r <= '0;
      leave_tog_r  <= '0;
    end else begin
      if (i_append) begin
        append_tog_r[i_append_addr] <= !append_tog_r[i_append_addr];
      end
      if (i_upd_leave) begin
        leave_tog_r[upd_addr] <= !leave_tog_r[upd_addr];
      end
    end
  end

  assign o_qcfg_listed = append_tog_r[i_qcfg_addr] ^ leave_tog_r[i_qcfg_addr];
  assign o_act_listed = append_tog_r[i_act_addr] ^ leave_tog_r[i_act_addr];
  assign o_act_read_listed = append_tog_r[i_act_read_addr] ^ leave_tog_r[i_act_read_addr];
  assign o_act_read_away = away_r[i_act_read_addr];
  assign o_ret_read_listed = append_tog_r[i_ret_read_addr] ^ leave_tog_r[i_ret_read_addr];
  assign o_ret_read_pending = pending_r[i_ret_read_addr];

  // Counts. The update's operation or park takes the next count, and so do
  // a refresh after a cut wait and a setting. A setting in the cycle of
  // either comes after it, because its own operation issues later.
  assign upd_step = i_op_valid || i_upd_parks;
  assign refresh_step = expire_take && !expire_rejoin;
  assign o_op_count = count_r[upd_addr] + 1'b1;
  assign o_refresh_count = count_r[qaddr_t'(i_expire_qid)] + 1'b1;

  always_ff @(posedge i_clk) begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (!i_rst_n) begin
        count_r[queue] <= '0;
      end else begin
        count_r[queue] <= count_r[queue]
            + count_t'(upd_step && upd_addr == qaddr_t'(queue))
            + count_t'(refresh_step && qaddr_t'(i_expire_qid) == qaddr_t'(queue))
            + count_t'(i_set_done && qaddr_t'(i_set_qid) == qaddr_t'(queue));
      end
    end
  end

  // Replies and expiries. A reply of an older operation is dropped, and so
  // is one that meets a setting of its queue.
  assign open_current = i_open_count == count_r[qaddr_t'(i_open_qid)]
      && !(i_set_done && i_set_qid == i_open_qid);
  assign closed_current = i_closed_count == count_r[qaddr_t'(i_closed_qid)]
      && !(i_set_done && i_set_qid == i_closed_qid);
  assign open_take = i_open_valid && flight_r[qaddr_t'(i_open_qid)] && open_current;
  // An open reply whose bucket opens after the first decision that a
  // return could reach is filed in the wheel at its open cycle, so that a
  // queue voided once is not picked again before it opens
  assign open_file = open_take && i_open_later;
  assign open_now = open_take && !i_open_later;
  assign closed_take = i_closed_valid && flight_r[qaddr_t'(i_closed_qid)] && closed_current;
  // The expiry and a setting's return give way to any open reply that would
  // return now, taken or not, which keeps the reply's count compare off
  // their ready
  assign open_claim = i_open_valid && !i_open_later;
  // An expiry whose tag is not its queue's current one is stale, left by a
  // setting that brought the queue back early, and is dropped.
  assign expire_current = i_expire_tag == tag_r[qaddr_t'(i_expire_qid)];
  assign stale_drop = i_expire_valid && !expire_current;
  assign expire_rejoin = !cut_r[qaddr_t'(i_expire_qid)];
  assign o_expire_ready = expire_current
      ? !set_rejoin_valid_r && (expire_rejoin ? !rejoin_full && !open_claim : i_refresh_ready)
      : !set_held_r[qaddr_t'(i_expire_qid)] || release_ok;
  assign expire_take = i_expire_valid && o_expire_ready && expire_current;
  assign stale_take = stale_drop && o_expire_ready;
  assign o_refresh_valid = i_expire_valid && expire_current && !expire_rejoin && !set_rejoin_valid_r;
  assign o_refresh_qid = i_expire_qid;
  assign set_push = set_rejoin_valid_r && !open_claim;
  // An emptied queue has nothing to append, so its open reply ends the
  // flight at once and leaves the return lane free. It still goes through
  // that lane while an activation of the queue is in the activation lane,
  // because that activation may have found the queue away, and it then
  // merges into the return or is absorbed ahead of it.
  assign open_seen = i_act_read_valid && i_act_read_addr == qaddr_t'(i_open_qid)
      || i_act_valid && i_act_addr == qaddr_t'(i_open_qid);
  assign open_done = open_now && !pending_r[qaddr_t'(i_open_qid)] && !open_seen;
  // The same holds for an emptied queue back from the wheel. Its open mark
  // is still made, and a pick that comes before it is voided.
  assign expire_seen = i_act_read_valid && i_act_read_addr == qaddr_t'(i_expire_qid)
      || i_act_valid && i_act_addr == qaddr_t'(i_expire_qid);
  assign expire_done = expire_take && expire_rejoin && !pending_r[qaddr_t'(i_expire_qid)]
      && !expire_seen;
  assign rejoin_push = open_now && !open_done || expire_take && expire_rejoin && !expire_done
      || set_push;
  always_comb begin
    if (open_now) begin
      rejoin_push_data = '{qid: i_open_qid, front: i_open_front, wheel: 1'b0};
    end else if (set_push) begin
      rejoin_push_data = '{
          qid: set_rejoin_qid_r,
          front: front_r[qaddr_t'(set_rejoin_qid_r)],
          wheel: 1'b0
      };
    end else begin
      rejoin_push_data = '{
          qid: i_expire_qid,
          front: front_r[qaddr_t'(i_expire_qid)],
          wheel: 1'b1
      };
    end
  end

  // A setting of a queue that waits in the wheel brings it back at once: the
  // bucket is full again. Its tag changes, so that its entry in the wheel
  // is dropped when it returns or migrates. A queue in flight comes back at
  // once too, and the reply it waited for is dropped by its count. While a
  // stale entry is still out, flipping the one tag bit again would file the
  // queue under that entry's node, which would then return as a current one.
  // Such a setting is held, and the drop of the stale entry brings the queue
  // back instead. The wheel drops a stale entry at its next migration, so
  // the hold ends within one level-one span.
  assign o_check_stale = i_check_tag != tag_r[qaddr_t'(i_check_qid)];

  // A queue parked in the cycle of the setting counts as in the wheel
  assign set_in_wheel = i_set_done && (wheel_r[qaddr_t'(i_set_qid)]
      || i_upd_parks && i_upd_qid == i_set_qid) && !(expire_take && i_expire_qid == i_set_qid);
  assign set_free = !stale_r[qaddr_t'(i_set_qid)] || stale_take && i_expire_qid == i_set_qid;
  assign set_now = set_in_wheel && set_free;
  assign set_hold = set_in_wheel && !set_free;
  // A queue waiting for a reply, also one that starts to wait in the cycle
  // of the setting
  assign set_fly = i_set_done && (flight_r[qaddr_t'(i_set_qid)]
      || i_upd_away && !i_upd_parks && i_upd_qid == i_set_qid
      || refresh_step && i_expire_qid == i_set_qid);

  // A drop that ends a hold waits for an empty return queue and a cycle
  // without a setting of another queue, so that one return is queued at a
  // time. Any such setting holds it, whether its queue returns or not,
  // because the update's leave and park would reach the wheel's ready here.
  assign release_ok = !set_rejoin_valid_r && !(i_set_done && i_set_qid != i_expire_qid);
  assign set_release = stale_take && set_held_r[qaddr_t'(i_expire_qid)];
  assign set_refile = set_now || set_release;
  assign refile_qid = set_now ? qaddr_t'(i_set_qid) : qaddr_t'(i_expire_qid);
  assign set_back = set_refile || set_fly;
  assign back_qid = set_now || set_fly ? i_set_qid : i_expire_qid;

  // Returns of settings, two deep, because a setting can complete while
  // the return of a released hold still waits for the return FIFO
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_rejoin_valid_r <= 1'b0;
      set_rejoin_qid_r   <= '0;
      set_later_valid_r  <= 1'b0;
      set_later_qid_r    <= '0;
    end else if (!set_rejoin_valid_r || set_push) begin
      set_rejoin_valid_r <= set_later_valid_r || set_back;
      set_rejoin_qid_r   <= set_later_valid_r ? set_later_qid_r : back_qid;
      set_later_valid_r  <= set_later_valid_r && set_back;
      set_later_qid_r    <= back_qid;
    end else if (set_back) begin
      set_later_valid_r <= 1'b1;
      set_later_qid_r   <= back_qid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_held_r <= '0;
    end else begin
      if (set_hold) begin
        set_held_r[qaddr_t'(i_set_qid)] <= 1'b1;
      end
      if (set_refile) begin
        set_held_r[refile_qid] <= 1'b0;
      end
      if (expire_take) begin
        set_held_r[qaddr_t'(i_expire_qid)] <= 1'b0;
      end
    end
  end

  // Each tag steps on its own, so that no read of the tags at the set queue
  // is needed. That read made synthesis build a copy of the whole read for
  // every tag.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (set_refile && refile_qid == qaddr_t'(queue)) begin
          tag_r[queue] <= tag_r[queue] + 1'b1;
        end
      end
    end
  end

  // Queues with a stale entry out in the wheel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
    end else begin
      if (stale_take) begin
        stale_r[qaddr_t'(i_expire_qid)] <= 1'b0;
      end
      if (set_refile) begin
        stale_r[refile_qid] <= 1'b1;
      end
    end
  end

  // Queues back from the wheel, whose buckets open when the mark leaves.
  // The update keeps such a queue listed, also one cycle after the mark
  // left, while the bucket flag is written. A queue filed at a foreseen open
  // cycle gets no mark, because the result of its charge is newer than the
  // foresight and can open the bucket later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= OPEN_MARK_DELAY + 1; stage++) begin
        open_mark_r[stage] <= '0;
      end
    end else begin
      open_mark_r[1] <= '{
          valid: expire_take && expire_rejoin && !foreseen_r[qaddr_t'(i_expire_qid)],
          qid: i_expire_qid
      };
      for (int stage = 2; stage <= OPEN_MARK_DELAY + 1; stage++) begin
        open_mark_r[stage] <= open_mark_r[stage-1];
      end
    end
  end

  always_comb begin
    o_upd_opening = 1'b0;
    for (int stage = 1; stage <= OPEN_MARK_DELAY + 1; stage++) begin
      if (open_mark_r[stage].valid && open_mark_r[stage].qid == i_upd_qid) begin
        o_upd_opening = 1'b1;
      end
    end
  end

  assign o_opened_valid = open_mark_r[OPEN_MARK_DELAY].valid;
  assign o_opened_qid = open_mark_r[OPEN_MARK_DELAY].qid;

  assign o_replies_backed_up = rejoin_count > $bits(
      rejoin_count
  )'(REJOIN_LIMIT) || insert_count > $bits(
      insert_count
  )'(INSERT_LIMIT) || park_count > $bits(
      park_count
  )'(PARK_LIMIT) || open_count > $bits(
      open_count
  )'(OPEN_LIMIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      away_r     <= '0;
      flight_r   <= '0;
      wheel_r    <= '0;
      pending_r  <= '0;
      cut_r      <= '0;
      front_r    <= '0;
      foreseen_r <= '0;
    end else begin
      if (i_upd_away) begin
        away_r[upd_addr]    <= 1'b1;
        pending_r[upd_addr] <= i_peek_more || i_upd_void_leave || i_upd_park;
        front_r[upd_addr]   <= i_upd_void_leave || i_upd_parks;
        flight_r[upd_addr]  <= !i_upd_parks;
      end
      if (refresh_step) begin
        flight_r[qaddr_t'(i_expire_qid)] <= 1'b1;
      end
      if (open_take) begin
        flight_r[qaddr_t'(i_open_qid)] <= 1'b0;
      end
      if (closed_take) begin
        flight_r[qaddr_t'(i_closed_qid)] <= 1'b0;
      end
      if (set_fly) begin
        flight_r[qaddr_t'(i_set_qid)] <= 1'b0;
      end
      if (i_upd_parks) begin
        wheel_r[upd_addr]    <= 1'b1;
        cut_r[upd_addr]      <= 1'b0;
        foreseen_r[upd_addr] <= i_upd_serve_park;
      end
      if (open_file) begin
        wheel_r[qaddr_t'(i_open_qid)]    <= 1'b1;
        cut_r[qaddr_t'(i_open_qid)]      <= 1'b0;
        front_r[qaddr_t'(i_open_qid)]    <= i_open_front;
        foreseen_r[qaddr_t'(i_open_qid)] <= 1'b0;
      end
      if (closed_take) begin
        wheel_r[qaddr_t'(i_closed_qid)]    <= 1'b1;
        cut_r[qaddr_t'(i_closed_qid)]      <= i_closed_cut;
        foreseen_r[qaddr_t'(i_closed_qid)] <= 1'b0;
      end
      if (expire_take) begin
        wheel_r[qaddr_t'(i_expire_qid)] <= 1'b0;
      end
      if (set_refile) begin
        wheel_r[refile_qid] <= 1'b0;
        cut_r[refile_qid]   <= 1'b0;
      end
      if (i_ret_pop) begin
        away_r[i_ret_addr]    <= 1'b0;
        pending_r[i_ret_addr] <= 1'b0;
      end
      if (open_done) begin
        away_r[qaddr_t'(i_open_qid)] <= 1'b0;
      end
      if (expire_done) begin
        away_r[qaddr_t'(i_expire_qid)] <= 1'b0;
      end
      if (i_act_absorb) begin
        pending_r[i_act_addr] <= 1'b1;
      end
      if (i_qcfg_create) begin
        pending_r[i_qcfg_create_addr] <= 1'b0;
      end
    end
  end

  gtm_fifo #(
      .DEPTH(REJOIN_DEPTH),
      .WIDTH($bits(rejoin_t))
  ) u_rejoin_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rejoin_push),
      .i_data (rejoin_push_data),
      .o_full (rejoin_full),
      .i_pop  (i_rejoin_load),
      .o_data (rejoin_head),
      .o_empty(rejoin_empty),
      .o_count(rejoin_count)
  );

  assign o_rejoin_empty = rejoin_empty;
  assign o_rejoin_qid   = rejoin_head.qid;
  assign o_rejoin_front = rejoin_head.front;
  assign o_rejoin_wheel = rejoin_head.wheel;

  gtm_fifo #(
      .DEPTH(INSERT_DEPTH),
      .WIDTH($bits(insert_t))
  ) u_insert_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (closed_take),
      .i_data ({i_closed_qid, tag_r[qaddr_t'(i_closed_qid)], insert_push_time}),
      .o_full (insert_full),
      .i_pop  (o_insert_valid && i_insert_ready && park_empty && open_empty),
      .o_data (insert_head),
      .o_empty(insert_empty),
      .o_count(insert_count)
  );

  // A cut wait is filed at the cut, where the refresh takes over
  assign insert_push_time = i_closed_cut ? i_closed_time : i_closed_time - time_t'(REJOIN_LEAD);

  // Parked queues, filed ahead of the closed replies
  assign park_time = i_time - time_t'(REJOIN_LEAD) + (i_upd_serve_park ? time_t'(i_next_wait)
      : i_upd_later ? time_t'(i_later_wait) : time_t'(i_open_wait));

  gtm_fifo #(
      .DEPTH(PARK_DEPTH),
      .WIDTH($bits(insert_t))
  ) u_park_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_upd_parks),
      .i_data ({i_upd_qid, tag_r[upd_addr], park_time}),
      .o_full (park_full),
      .i_pop  (i_insert_ready && !park_empty),
      .o_data (park_head),
      .o_empty(park_empty),
      .o_count(park_count)
  );

  gtm_fifo #(
      .DEPTH(OPEN_DEPTH),
      .WIDTH($bits(insert_t))
  ) u_open_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (open_file),
      .i_data ({i_open_qid, tag_r[qaddr_t'(i_open_qid)], i_open_time - time_t'(REJOIN_LEAD)}),
      .o_full (open_full),
      .i_pop  (i_insert_ready && park_empty && !open_empty),
      .o_data (open_head),
      .o_empty(open_empty),
      .o_count(open_count)
  );

  // Parked queues first, then open replies, then closed replies
  always_comb begin
    o_insert_valid = !park_empty || !open_empty || !insert_empty;
    if (!park_empty) begin
      {o_insert_qid, o_insert_tag, o_insert_time} = park_head;
    end else if (!open_empty) begin
      {o_insert_qid, o_insert_tag, o_insert_time} = open_head;
    end else begin
      {o_insert_qid, o_insert_tag, o_insert_time} = insert_head;
    end
  end

`ifndef SYNTHESIS
  a_listed_not_away :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((append_tog_r ^ leave_tog_r) & away_r) == '0);

  a_wheel_only_away :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wheel_r & ~away_r) == '0);

  a_flight_only_away :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (flight_r & ~away_r) == '0 && (flight_r & wheel_r) == '0);

  a_pending_only_away :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pending_r & ~away_r) == '0);

  a_away_from_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_away |-> i_upd_leave);

  a_expire_from_wheel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_expire_valid && expire_current |-> wheel_r[qaddr_t'(i_expire_qid)]);

  a_stale_drop_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stale_drop |-> stale_r[qaddr_t'(i_expire_qid)]);

  a_opened_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_set_done |-> int'(i_set_qid) < NUM_QUEUES)
      and (i_expire_valid |-> int'(i_expire_qid) < NUM_QUEUES));

  a_set_rejoin_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      set_back |-> !set_later_valid_r || set_push);

  a_release_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      set_release && i_set_qid != i_expire_qid |-> !set_rejoin_valid_r && !set_now && !set_fly);

  a_held_in_wheel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (set_held_r & ~wheel_r) == '0);

  a_held_with_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (set_held_r & ~stale_r) == '0);

  // No queue comes back twice from one time out of its list
  logic [NUM_QUEUES-1:0] returned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      returned_r <= '0;
    end else begin
      if (rejoin_push) begin
        returned_r[qaddr_t'(rejoin_push_data.qid)] <= 1'b1;
      end
      if (open_done) begin
        returned_r[qaddr_t'(i_open_qid)] <= 1'b1;
      end
      if (expire_done) begin
        returned_r[qaddr_t'(i_expire_qid)] <= 1'b1;
      end
      if (i_upd_away) begin
        returned_r[upd_addr] <= 1'b0;
      end
    end
  end

  a_returned_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rejoin_push |-> !returned_r[qaddr_t'(rejoin_push_data.qid)])
      and (open_done |-> !returned_r[qaddr_t'(i_open_qid)])
      and (expire_done |-> !returned_r[qaddr_t'(i_expire_qid)])
      and (set_back |-> !returned_r[qaddr_t'(back_qid)]
      || i_upd_away && qaddr_t'(i_upd_qid) == qaddr_t'(back_qid)));

  // A wait for the bucket ends once: by a reply of the newest operation, or
  // by a setting. A queue goes back to waiting only by leaving its list
  // again or by the refresh after a cut wait.
  logic [NUM_QUEUES-1:0] way_back_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      way_back_r <= '0;
    end else begin
      if (open_take) begin
        way_back_r[qaddr_t'(i_open_qid)] <= 1'b1;
      end
      if (closed_take) begin
        way_back_r[qaddr_t'(i_closed_qid)] <= 1'b1;
      end
      if (set_fly) begin
        way_back_r[qaddr_t'(i_set_qid)] <= 1'b1;
      end
      if (refresh_step) begin
        way_back_r[qaddr_t'(i_expire_qid)] <= 1'b0;
      end
      if (i_upd_away) begin
        way_back_r[upd_addr] <= 1'b0;
      end
    end
  end

  a_one_way_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (open_take |-> !way_back_r[qaddr_t'(i_open_qid)])
      and (closed_take |-> !way_back_r[qaddr_t'(i_closed_qid)])
      and (set_fly |-> !way_back_r[qaddr_t'(i_set_qid)] || i_upd_away && i_upd_qid == i_set_qid
      || refresh_step && i_expire_qid == i_set_qid));

  // A queue voided out of its list without a refresh of its own waits for
  // the reply of its newest charge, which must still be on its way. A serve
  // park, like a park, leaves no reply to wait for, and so does a setting.
  logic [NUM_QUEUES-1:0] reply_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reply_owed_r <= '0;
    end else begin
      if (i_open_valid && i_open_count == count_r[qaddr_t'(i_open_qid)]) begin
        reply_owed_r[qaddr_t'(i_open_qid)] <= 1'b0;
      end
      if (i_closed_valid && i_closed_count == count_r[qaddr_t'(i_closed_qid)]) begin
        reply_owed_r[qaddr_t'(i_closed_qid)] <= 1'b0;
      end
      if (upd_step) begin
        reply_owed_r[upd_addr] <= i_op_valid && !i_upd_parks;
      end
      if (refresh_step) begin
        reply_owed_r[qaddr_t'(i_expire_qid)] <= 1'b1;
      end
      if (i_set_done) begin
        reply_owed_r[qaddr_t'(i_set_qid)] <= 1'b0;
      end
    end
  end

  a_void_waits_for_charge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_void_leave && !i_op_valid |-> reply_owed_r[upd_addr]
      || i_set_done && i_set_qid == i_upd_qid)
  else $error("queue %0d voided out of its list with no reply on its way", $sampled(i_upd_qid));

  a_rejoin_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rejoin_push |-> !rejoin_full);

  a_insert_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (closed_take |-> !insert_full) and (i_upd_parks |-> !park_full) and (open_file |-> !open_full));

  a_one_reply_each :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(open_take && closed_take && i_open_qid == i_closed_qid));

  a_absorb_while_away :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_act_absorb |-> away_r[i_act_addr]);

  a_done_not_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_done |-> !(i_ret_pop && i_ret_addr == qaddr_t'(i_open_qid)));

  a_expire_done_not_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      expire_done |-> !(i_ret_pop && i_ret_addr == qaddr_t'(i_expire_qid)));

  a_return_was_away :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ret_pop |-> away_r[i_ret_addr]);

  a_absorb_not_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act_absorb |-> !(i_ret_pop && i_ret_addr == i_act_addr));

  // No queue is appended twice, also not by the two lanes one after the other
  a_append_not_member :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append |-> !(append_tog_r[i_append_addr] ^ leave_tog_r[i_append_addr]));
`endif

endmodule
