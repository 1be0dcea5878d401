// WRED ramps of the eight threshold profiles and the random number register.
// It runs beside the admission pipeline: in R1 we take the queue's length in
// both forms that admission prepares (without and with the decision in D) and
// turn each into its distance from the ramp's minimum and maximum, and in D we
// pick one by that decision's outcome and compare the ramp product with R.
module gtm_wred
  import gtm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register window
    input  logic     i_win_valid,
    input  win_req_t i_win_req,
    output logic     o_win_ready,
    output win_rsp_t o_win_rsp,

    // R1: one evaluation per lossy decision
    input logic                 i_r1_valid,
    input logic                 i_r1_lossy,
    input logic [PROFILE_W-1:0] i_r1_profile,
    input cell_cnt_t            i_r1_held,
    input cell_cnt_t            i_r1_prev_cells,

    // D: outcome of the previous decision on this queue, and the verdict
    input  logic      i_d_prev_added,
    input  logic      i_d_ecn_capable,
    output logic      o_d_hit,
    output adm_code_e o_d_code
);

  localparam int SLOPE_W = 16;
  localparam int RANDOM_W = 20;
  localparam int LFSR_W = 32;
  localparam int LFSR_STEPS = 32;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 32'h8020_0003;
  localparam logic [LFSR_W-1:0] LFSR_RESET = 32'h0000_0001;
  localparam int DIFF_W = CELL_CNT_W + 2;
  localparam int PRODUCT_W = CELL_CNT_W + SLOPE_W;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef diff_t [1:0] diff_pair_t;

  typedef struct packed {
    logic                 mark_max;
    logic                 enable;
    logic [SLOPE_W-1:0]   slope;
    cell_cnt_t            max;
    cell_cnt_t            min;
  } ramp_t;

  // Register offsets in the window
  localparam logic [7:0] OFFSET_LFSR = 8'h80;
  localparam logic [1:0] FIELD_MIN = 2'd0;
  localparam logic [1:0] FIELD_MAX = 2'd1;
  localparam logic [1:0] FIELD_SLOPE = 2'd2;
  localparam logic [1:0] FIELD_CTRL = 2'd3;

  function automatic logic [LFSR_W-1:0] lfsr_advance(logic [LFSR_W-1:0] state);
    logic [LFSR_W-1:0] next;
    next = state;
    for (int step = 0; step < LFSR_STEPS; step++) begin
      next = (next >> 1) ^ (next[0] ? LFSR_TAPS : '0);
    end
    return next;
  endfunction

  function automatic diff_t as_diff(cell_cnt_t value);
    return diff_t'(value);
  endfunction

  // Registers
  ramp_t [NUM_PROFILES-1:0] ramp_r;
  logic [LFSR_W-1:0] lfsr_r;

  logic [7:0] win_offset;
  logic [PROFILE_W-1:0] win_profile;
  logic [1:0] win_field;
  logic win_is_ramp;
  logic win_is_lfsr;
  logic win_error;
  logic [REG_DATA_W-1:0] win_rdata;
  logic ramp_write;
  logic lfsr_load;
  logic [REG_DATA_W-1:0] wdata;

  assign win_offset = i_win_req.addr[7:0];
  assign win_profile = win_offset[4+:PROFILE_W];
  assign win_field = win_offset[3:2];
  assign win_is_ramp = !win_offset[7];
  assign win_is_lfsr = win_offset == OFFSET_LFSR;
  assign wdata = i_win_req.wdata;

  // A zero seed would lock the register, so the write is refused.
  assign win_error = !(win_is_ramp || win_is_lfsr) ||
      (win_is_lfsr && i_win_req.write && wdata == '0);
  assign ramp_write = i_win_valid && i_win_req.write && win_is_ramp;
  assign lfsr_load = i_win_valid && i_win_req.write && win_is_lfsr && !win_error;

  always_comb begin
    win_rdata = '0;
    if (win_is_lfsr) begin
      win_rdata = lfsr_r;
    end else if (win_is_ramp) begin
      case (win_field)
        FIELD_MIN: win_rdata = REG_DATA_W'(ramp_r[win_profile].min);
        FIELD_MAX: win_rdata = REG_DATA_W'(ramp_r[win_profile].max);
        FIELD_SLOPE: win_rdata = REG_DATA_W'(ramp_r[win_profile].slope);
        FIELD_CTRL:
        win_rdata = REG_DATA_W'({ramp_r[win_profile].mark_max, ramp_r[win_profile].enable});
        default: win_rdata = '0;
      endcase
    end
  end

  assign o_win_ready = i_win_valid;
  assign o_win_rsp = '{error: win_error, rdata: win_error ? '0 : win_rdata};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ramp_r <= '0;
    end else if (ramp_write) begin
      case (win_field)
        FIELD_MIN: ramp_r[win_profile].min <= wdata[CELL_CNT_W-1:0];
        FIELD_MAX: ramp_r[win_profile].max <= wdata[CELL_CNT_W-1:0];
        FIELD_SLOPE: ramp_r[win_profile].slope <= wdata[SLOPE_W-1:0];
        FIELD_CTRL: begin
          ramp_r[win_profile].enable   <= wdata[0];
          ramp_r[win_profile].mark_max <= wdata[1];
        end
        default: ;
      endcase
    end
  end

  // Random number, one advance per evaluation; a seed load wins
  logic evaluate;

  assign evaluate = i_r1_valid && i_r1_lossy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r <= LFSR_RESET;
    end else if (lfsr_load) begin
      lfsr_r <= wdata;
    end else if (evaluate) begin
      lfsr_r <= lfsr_advance(lfsr_r);
    end
  end

  // R1: distances of both queue lengths from the ramp ends
  ramp_t r1_ramp;
  diff_pair_t r1_over_min;
  diff_pair_t r1_below_max;
  diff_t r1_held_prev;

  assign r1_ramp = ramp_r[i_r1_profile];
  assign r1_held_prev = as_diff(i_r1_held) + as_diff(i_r1_prev_cells);

  assign r1_over_min[0] = as_diff(i_r1_held) - as_diff(r1_ramp.min);
  assign r1_over_min[1] = r1_held_prev - as_diff(r1_ramp.min);
  assign r1_below_max[0] = as_diff(i_r1_held) - as_diff(r1_ramp.max);
  assign r1_below_max[1] = r1_held_prev - as_diff(r1_ramp.max);

  logic d_valid_r;
  logic d_enable_r;
  logic d_mark_max_r;
  logic [SLOPE_W-1:0] d_slope_r;
  logic [RANDOM_W-1:0] d_random_r;
  diff_pair_t d_over_min_r;
  logic [1:0] d_at_max_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= i_r1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_r1_valid) begin
      d_enable_r      <= r1_ramp.enable;
      d_mark_max_r    <= r1_ramp.mark_max;
      d_slope_r       <= r1_ramp.slope;
      d_random_r      <= lfsr_r[RANDOM_W-1:0];
      d_over_min_r    <= r1_over_min;
      d_at_max_r[0]   <= r1_below_max[0] >= 0;
      d_at_max_r[1]   <= r1_below_max[1] >= 0;
    end
  end

  // D: ramp product against R
  diff_t over_min;
  logic at_max;
  logic [PRODUCT_W-1:0] product;
  logic selected;

  assign over_min = d_over_min_r[i_d_prev_added];
  assign at_max = d_at_max_r[i_d_prev_added];
  assign product = over_min[CELL_CNT_W-1:0] * d_slope_r;
  assign selected = over_min > 0 && product > PRODUCT_W'(d_random_r);

  always_comb begin
    o_d_hit  = 1'b0;
    o_d_code = ADM_ADMIT;
    if (d_valid_r && d_enable_r && at_max) begin
      o_d_hit  = 1'b1;
      o_d_code = i_d_ecn_capable && d_mark_max_r ? ADM_MARK : ADM_DROP_WRED_MAX;
    end else if (d_valid_r && d_enable_r && selected) begin
      o_d_hit  = 1'b1;
      o_d_code = i_d_ecn_capable ? ADM_MARK : ADM_DROP_WRED;
    end
  end

  logic unused_addr;

  assign unused_addr = ^{i_win_req.addr[REG_ADDR_W-1:8], i_win_req.addr[1:0]};

`ifndef SYNTHESIS
  a_lfsr_never_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lfsr_r != '0);

  a_positive_distance_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d_valid_r && over_min > 0 |-> over_min < diff_t'(2 ** CELL_CNT_W));
`endif

endmodule
