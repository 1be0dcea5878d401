// One set of token buckets (the class CIR buckets, the class EIR buckets or
// the port buckets). A charge lowers its bucket's margin at once and marks the
// bucket, and a marked bucket later gets a pass through the refill pipeline,
// whose result sets the margin again and, for a negative level, yields the
// cycle at which the bucket opens. Settings and levels sit in RAMs, and a
// setting only marks its bucket fresh, so that its first pass starts full.
module gtm_shaper_lane
  import gtm_pkg::*;
#(
    parameter int NUM_BUCKETS = 128,
    parameter int TIME_W = 32,
    parameter bit UNSHAPED_OPEN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [TIME_W-1:0] i_time,

    // Charges in the cycle after the decision, with the port overhead
    input logic                           i_charge_valid,
    input logic [$clog2(NUM_BUCKETS)-1:0] i_charge_idx,
    input len_t                           i_charge_len,
    input logic [         OVERHEAD_W-1:0] i_charge_overhead,

    // Settings, reciprocal already computed
    input  logic                           i_set_valid,
    input  logic [$clog2(NUM_BUCKETS)-1:0] i_set_idx,
    input  logic                           i_set_shaped,
    input  logic [             RATE_W-1:0] i_set_rate,
    input  logic [            BURST_W-1:0] i_set_burst,
    input  logic [     SHAPER_RECIP_W-1:0] i_set_recip,
    output logic                           o_set_ready,

    // Register reads, held until answered
    input  logic                                    i_read_valid,
    input  logic          [$clog2(NUM_BUCKETS)-1:0] i_read_idx,
    input  shaper_field_e                           i_read_field,
    output logic                                    o_read_ready,
    output logic          [         REG_DATA_W-1:0] o_read_data,

    output logic [NUM_BUCKETS-1:0] o_open
);

  localparam int IDX_W = $clog2(NUM_BUCKETS);
  // Pending bytes of one bucket: charges of up to 28 decisions
  localparam int PEND_W = 18;
  localparam int INFLIGHT_W = 19;
  // Whole bytes of a level, signed, from below -2^19 to the largest burst
  localparam int LEVEL_W = 27;
  localparam int DEBT_W = 20;
  // Low bits of the counter that an open cycle keeps
  localparam int OPEN_W = 16;
  localparam int SCRUB_SHIFT = TIME_W - 2 - IDX_W;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [OPEN_W-1:0] open_t;
  typedef logic [PEND_W-1:0] pend_t;
  typedef logic signed [LEVEL_W-1:0] level_t;

  // Settings and the time of the bucket's last pass, one RAM word
  typedef struct packed {
    logic [RATE_W-1:0]         rate;
    logic [BURST_W-1:0]        burst;
    logic [SHAPER_RECIP_W-1:0] recip;
    time_t                     last;
  } setting_t;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_SETTING,
    READ_ISSUE,
    READ_LEVEL
  } read_state_e;

  // Bucket state
  logic        [       NUM_BUCKETS-1:0] shaped;
  logic        [       NUM_BUCKETS-1:0] configured;
  logic        [       NUM_BUCKETS-1:0] fresh;
  logic        [       NUM_BUCKETS-1:0] dirty;
  logic        [        INFLIGHT_W-1:0] take_inflight;

  // Setting RAM
  logic                                 setting_re;
  idx_t                                 setting_raddr;
  setting_t                             setting_rdata;
  logic                                 setting_we;
  idx_t                                 setting_waddr;
  setting_t                             setting_wdata;

  // Issue
  logic        [       NUM_BUCKETS-1:0] request;
  logic        [       NUM_BUCKETS-1:0] recent;
  logic                                 grant_valid;
  logic        [       NUM_BUCKETS-1:0] grant;
  idx_t                                 grant_idx;
  logic                                 take_valid;
  idx_t                                 take_idx;

  // Results
  logic                                 result_valid;
  idx_t                                 result_idx;
  logic                                 result_read;
  open_t                                result_when;
  level_t                               result_level;
  level_t                               result_cap;
  pend_t                                result_pend;
  logic                                 result_closed;
  logic        [DEBT_W+RATE_FRAC_W-1:0] result_debt;
  logic        [    SHAPER_RECIP_W-1:0] result_recip;
  logic                                 open_valid;
  idx_t                                 open_idx;
  open_t                                open_time;
  logic                                 open_far;
  logic                                 open_due;

  // Settings
  logic                                 refill_hit;
  logic                                 open_hit;
  logic                                 set_waiting;
  logic                                 set_apply;

  // Scrubber
  idx_t                                 scrub_idx_r;
  logic                                 scrub_tick;

  // Reads
  read_state_e                          read_state_r;
  logic                                 read_start;
  logic                                 read_level;
  logic                                 read_setting;
  logic                                 read_shaped_r;
  logic                                 read_configured_r;
  logic                                 read_answer;
  logic        [        REG_DATA_W-1:0] read_data;

  // Issue. A bucket is issued again only four cycles after its last issue, so
  // that the level read of the later pass sees the write-back of the earlier.
  always_comb begin
    request = dirty & shaped & ~recent;
    if (i_set_valid) begin
      request[i_set_idx] = 1'b0;
    end
    // A register read of a rate or burst takes the setting RAM's read port
    // for a cycle, and a setting held up by a first stage takes its write
    // port in the next
    if (read_setting || set_waiting && take_valid) begin
      request = '0;
    end
  end

  gtm_rr_arb #(
      .N(NUM_BUCKETS)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (request),
      .i_advance  (grant_valid),
      .o_valid    (grant_valid),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  // A setting applies in a cycle with no pass of its bucket anywhere and no
  // issue of it, so nothing in flight writes the bucket afterwards
  assign set_waiting = i_set_valid && !refill_hit && !open_hit;
  assign set_apply   = set_waiting && !take_valid;
  assign o_set_ready = set_apply;

  // Scrubber, one bucket every 2^(TIME_W-2) / NUM_BUCKETS cycles
  if (SCRUB_SHIFT > 0) begin : g_scrub_slow
    assign scrub_tick = i_time[SCRUB_SHIFT-1:0] == '0;
  end else begin : g_scrub_every
    assign scrub_tick = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_idx_r <= '0;
    end else if (scrub_tick) begin
      scrub_idx_r <= scrub_idx_r == idx_t'(NUM_BUCKETS - 1) ? '0 : scrub_idx_r + 1'b1;
    end
  end

  // Settings, read at the issue and by register reads. The first stage
  // writes the word back with the time of its pass, and a setting writes it
  // in a cycle with no first stage.
  assign setting_re = grant_valid || read_setting;
  assign setting_raddr = read_setting ? i_read_idx : grant_idx;
  assign setting_we = set_apply || take_valid;

  always_comb begin
    if (set_apply) begin
      setting_waddr = i_set_idx;
      setting_wdata = '{rate: i_set_rate, burst: i_set_burst, recip: i_set_recip, last: i_time};
    end else begin
      setting_waddr = take_idx;
      setting_wdata = setting_rdata;
      setting_wdata.last = i_time;
    end
  end

  gtm_ram_1r1w #(
      .DEPTH(NUM_BUCKETS),
      .WIDTH($bits(setting_t))
  ) u_setting_ram (
      .i_clk  (i_clk),
      .i_re   (setting_re),
      .i_raddr(setting_raddr),
      .o_rdata(setting_rdata),
      .i_we   (setting_we),
      .i_waddr(setting_waddr),
      .i_wdata(setting_wdata)
  );

  // Refill and charge
  gtm_shaper_refill #(
      .NUM_BUCKETS(NUM_BUCKETS),
      .TIME_W     (TIME_W),
      .OPEN_W     (OPEN_W),
      .PEND_W     (PEND_W),
      .INFLIGHT_W (INFLIGHT_W),
      .LEVEL_W    (LEVEL_W),
      .DEBT_W     (DEBT_W)
  ) u_refill (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time         (i_time),
      .i_issue_valid  (grant_valid),
      .i_issue_idx    (grant_idx),
      .i_issue_read   (read_state_r == READ_ISSUE && grant_idx == i_read_idx),
      .i_issue_fresh  (|(grant & fresh)),
      .o_take_valid   (take_valid),
      .o_take_idx     (take_idx),
      .i_take_rate    (setting_rdata.rate),
      .i_take_burst   (setting_rdata.burst),
      .i_take_recip   (setting_rdata.recip),
      .i_take_last    (setting_rdata.last),
      .i_take_inflight(take_inflight),
      .o_recent       (recent),
      .i_query_idx    (i_set_idx),
      .o_query_hit    (refill_hit),
      .o_result_valid (result_valid),
      .o_result_idx   (result_idx),
      .o_result_read  (result_read),
      .o_result_when  (result_when),
      .o_result_level (result_level),
      .o_result_cap   (result_cap),
      .o_result_pend  (result_pend),
      .o_result_closed(result_closed),
      .o_result_debt  (result_debt),
      .o_result_recip (result_recip)
  );

  // Open cycle
  gtm_shaper_open #(
      .NUM_BUCKETS(NUM_BUCKETS),
      .TIME_W     (TIME_W),
      .OPEN_W     (OPEN_W),
      .DEBT_W     (DEBT_W)
  ) u_open (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time         (i_time[OPEN_W-1:0]),
      .i_result_valid (result_valid),
      .i_result_idx   (result_idx),
      .i_result_when  (result_when),
      .i_result_closed(result_closed),
      .i_result_debt  (result_debt),
      .i_result_recip (result_recip),
      .i_query_idx    (i_set_idx),
      .o_query_hit    (open_hit),
      .o_open_valid   (open_valid),
      .o_open_idx     (open_idx),
      .o_open_time    (open_time),
      .o_open_far     (open_far),
      .o_open_due     (open_due)
  );

  // Bucket state and margins
  gtm_shaper_nodes #(
      .NUM_BUCKETS  (NUM_BUCKETS),
      .OPEN_W       (OPEN_W),
      .UNSHAPED_OPEN(UNSHAPED_OPEN),
      .PEND_W       (PEND_W),
      .LEVEL_W      (LEVEL_W),
      .INFLIGHT_W   (INFLIGHT_W)
  ) u_nodes (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_time           (i_time[OPEN_W-1:0]),
      .i_charge_valid   (i_charge_valid),
      .i_charge_idx     (i_charge_idx),
      .i_charge_len     (i_charge_len),
      .i_charge_overhead(i_charge_overhead),
      .i_set_apply      (set_apply),
      .i_set_idx        (i_set_idx),
      .i_set_shaped     (i_set_shaped),
      .i_set_burst      (i_set_burst),
      .i_grant_valid    (grant_valid),
      .i_grant          (grant),
      .i_take_valid     (take_valid),
      .i_take_idx       (take_idx),
      .o_take_inflight  (take_inflight),
      .i_scrub_valid    (scrub_tick),
      .i_scrub_idx      (scrub_idx_r),
      .i_mark_valid     (read_start && read_level),
      .i_mark_idx       (i_read_idx),
      .i_result_valid   (result_valid),
      .i_result_idx     (result_idx),
      .i_result_closed  (result_closed),
      .i_result_cap     (result_cap),
      .i_result_pend    (result_pend),
      .i_open_valid     (open_valid),
      .i_open_idx       (open_idx),
      .i_open_time      (open_time),
      .i_open_far       (open_far),
      .i_open_due       (open_due),
      .o_shaped         (shaped),
      .o_configured     (configured),
      .o_fresh          (fresh),
      .o_dirty          (dirty),
      .o_open           (o_open)
  );

  // Register reads. Rate and burst answer from the setting RAM in the next
  // cycle, and a bucket never set reads as zero. A level read marks the
  // bucket, tags its next pass and answers when that pass has its level.
  assign read_level = i_read_field == SHAPER_FIELD_LEVEL && shaped[i_read_idx];
  assign read_start = i_read_valid && read_state_r == READ_IDLE;
  assign read_setting = read_start
      && (i_read_field == SHAPER_FIELD_RATE || i_read_field == SHAPER_FIELD_BURST);

  always_ff @(posedge i_clk) begin
    if (read_setting) begin
      read_shaped_r     <= shaped[i_read_idx];
      read_configured_r <= configured[i_read_idx];
    end
  end

  always_comb begin
    read_answer = 1'b0;
    read_data   = '0;
    case (read_state_r)
      READ_IDLE: begin
        // Levels of unshaped buckets and unknown fields read as zero
        if (i_read_valid && !read_level && !read_setting) begin
          read_answer = 1'b1;
        end
      end
      READ_SETTING: begin
        read_answer = 1'b1;
        if (read_configured_r) begin
          if (i_read_field == SHAPER_FIELD_RATE) begin
            read_data = {read_shaped_r, 1'b0, setting_rdata.rate};
          end else begin
            read_data = REG_DATA_W'(setting_rdata.burst);
          end
        end
      end
      READ_ISSUE: begin
        // A bucket set unshaped while its read waits reads as zero
        if (!shaped[i_read_idx]) begin
          read_answer = 1'b1;
        end
      end
      READ_LEVEL: begin
        if (result_valid && result_read) begin
          read_answer = 1'b1;
          read_data   = REG_DATA_W'(result_level);
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_state_r <= READ_IDLE;
    end else begin
      case (read_state_r)
        READ_IDLE: begin
          if (read_setting) begin
            read_state_r <= READ_SETTING;
          end else if (read_start && read_level) begin
            read_state_r <= READ_ISSUE;
          end
        end
        READ_SETTING: read_state_r <= READ_IDLE;
        READ_ISSUE: begin
          if (read_answer) begin
            read_state_r <= READ_IDLE;
          end else if (grant_valid && grant_idx == i_read_idx) begin
            read_state_r <= READ_LEVEL;
          end
        end
        READ_LEVEL: if (read_answer) read_state_r <= READ_IDLE;
        default: read_state_r <= READ_IDLE;
      endcase
    end
  end

  assign o_read_ready = read_answer;
  assign o_read_data  = read_data;

`ifndef SYNTHESIS
  // Checks
  a_set_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid && !o_set_ready |=> i_set_valid && $stable(
      {i_set_idx, i_set_shaped, i_set_rate}
  ));

  a_read_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid && read_state_r != READ_IDLE |-> $stable(
      {i_read_idx, i_read_field}
  ));

  a_set_rate_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid && i_set_shaped |-> i_set_rate >= RATE_W'(SHAPER_RATE_MIN) && i_set_burst != '0);

  a_setting_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_setting |-> !grant_valid);

  a_setting_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(set_apply && take_valid));

  // The pending bytes worked out at the take are those of a plain array
  a_take_pend_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_nodes.model_take_valid_r |-> u_refill.pend_r[2] == u_nodes.model_take_pend_r);

  a_set_waits_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) set_waiting |=> !take_valid || !i_set_valid);
`endif

endmodule
