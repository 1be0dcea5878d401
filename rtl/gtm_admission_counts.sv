// Shared-buffer counts of admission: the shared and headroom cells of every
// (ingress port, priority), the shared cells of every pool, the buffer's
// total, the descriptors, the headroom sum and the lossless descriptors of
// every pair. The decision that gtm_admission applies in this cycle adds to
// them and the release applied in the same cycle subtracts.
module gtm_admission_counts
  import gtm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Decision being applied
    input logic                      i_w_adds,
    input logic                      i_w_charges,
    input logic                      i_w_lossless,
    input logic                      i_w_headroom,
    input cell_cnt_t                 i_w_cells,
    input logic [PORT_W+PRIO_W-1:0]  i_w_pair,
    input logic [       POOL_W-1:0]  i_w_pool,

    // Release being applied, with the lossless flag of its priority
    input logic                      i_rel_queue,
    input logic [PORT_W+PRIO_W-1:0]  i_rel_pair,
    input logic                      i_rel_lossless,
    input logic [       POOL_W-1:0]  i_rel_pool,
    input cell_cnt_t                 i_rel_share_sub,
    input cell_cnt_t                 i_rel_head_sub,
    input cell_cnt_t                 i_rel_total_sub,

    // Counts, read by the requests in R1
    output cell_cnt_t [2**(PORT_W+PRIO_W)-1:0] o_share,
    output cell_cnt_t [2**(PORT_W+PRIO_W)-1:0] o_head,
    output cell_cnt_t [NUM_POOLS-1:0] o_pool,
    output cell_cnt_t                 o_total,
    output cell_cnt_t                 o_desc,
    output cell_cnt_t                 o_head_sum,

    // Descriptors held by lossless copies per (ingress port, priority)
    output cell_cnt_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] o_pg_desc,

    // Counts of every (ingress port, priority) for flow control
    output pg_occ_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] o_pg_occ
);

  localparam int CNT_W = CELL_CNT_W;
  localparam int PAIR_W = PORT_W + PRIO_W;
  localparam int NUM_PAIRS = 2 ** PAIR_W;

  typedef logic [CNT_W-1:0] count_t;
  typedef logic [PAIR_W-1:0] pair_t;

  // Inputs under the names that gtm_admission gives them
  logic                w_adds;
  logic                w_charges;
  logic                w_lossless_r;
  logic                w_headroom_r;
  count_t              w_cells_r;
  pair_t               w_pair_r;
  logic   [POOL_W-1:0] w_pool_r;
  logic                rel_queue;
  pair_t               rel_pair;
  logic   [POOL_W-1:0] rel_pool_r;
  count_t              rel_share_sub;
  count_t              rel_head_sub;
  count_t              rel_total_sub;

  assign w_adds        = i_w_adds;
  assign w_charges     = i_w_charges;
  assign w_lossless_r  = i_w_lossless;
  assign w_headroom_r  = i_w_headroom;
  assign w_cells_r     = i_w_cells;
  assign w_pair_r      = i_w_pair;
  assign w_pool_r      = i_w_pool;
  assign rel_queue     = i_rel_queue;
  assign rel_pair      = i_rel_pair;
  assign rel_pool_r    = i_rel_pool;
  assign rel_share_sub = i_rel_share_sub;
  assign rel_head_sub  = i_rel_head_sub;
  assign rel_total_sub = i_rel_total_sub;

  // Count registers
  count_t              share_r      [NUM_PAIRS];
  count_t              share_nxt    [NUM_PAIRS];
  count_t              head_r       [NUM_PAIRS];
  count_t              head_nxt     [NUM_PAIRS];
  count_t              pool_r       [NUM_POOLS];
  count_t              pool_nxt     [NUM_POOLS];
  count_t              total_r;
  count_t              total_nxt;
  count_t              desc_r;
  count_t              desc_nxt;
  count_t              head_sum_r;
  count_t              head_sum_nxt;

  // Count updates: last cycle's decision adds, this cycle's release subtracts
  count_t w_share_add;
  count_t w_head_add;
  count_t w_total_add;
  logic   same_pair;
  count_t share_at_w;
  count_t share_at_rel;
  count_t head_at_w;
  count_t head_at_rel;

  assign w_share_add = w_charges && !w_headroom_r ? w_cells_r : '0;
  assign w_head_add = w_charges && w_headroom_r ? w_cells_r : '0;
  assign w_total_add = w_charges ? w_cells_r : '0;
  assign same_pair = w_pair_r == rel_pair;

  assign share_at_w = share_r[w_pair_r] + w_share_add - (same_pair ? rel_share_sub : '0);
  assign share_at_rel = share_r[rel_pair] - rel_share_sub;
  assign head_at_w = head_r[w_pair_r] + w_head_add - (same_pair ? rel_head_sub : '0);
  assign head_at_rel = head_r[rel_pair] - rel_head_sub;

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      share_nxt[pair] = share_r[pair];
      head_nxt[pair]  = head_r[pair];
      if (pair_t'(pair) == w_pair_r) begin
        share_nxt[pair] = share_at_w;
        head_nxt[pair]  = head_at_w;
      end else if (pair_t'(pair) == rel_pair) begin
        share_nxt[pair] = share_at_rel;
        head_nxt[pair]  = head_at_rel;
      end
    end

    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      pool_nxt[pool] = pool_r[pool];
      if (w_pool_r == POOL_W'(pool)) begin
        pool_nxt[pool] = pool_nxt[pool] + w_share_add;
      end
      if (rel_pool_r == POOL_W'(pool)) begin
        pool_nxt[pool] = pool_nxt[pool] - rel_share_sub;
      end
    end

    total_nxt = total_r + w_total_add - rel_total_sub;
    desc_nxt = desc_r + count_t'(w_adds) - count_t'(rel_queue);
    head_sum_nxt = head_sum_r + w_head_add - rel_head_sub;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        share_r[pair] <= '0;
        head_r[pair]  <= '0;
      end
      for (int pool = 0; pool < NUM_POOLS; pool++) begin
        pool_r[pool] <= '0;
      end
      total_r <= '0;
      desc_r <= '0;
      head_sum_r <= '0;
    end else begin
      share_r <= share_nxt;
      head_r <= head_nxt;
      pool_r <= pool_nxt;
      total_r <= total_nxt;
      desc_r <= desc_nxt;
      head_sum_r <= head_sum_nxt;
    end
  end

  // Lossless descriptors per pair. The lossless flag of a release is read
  // now, which is exact because it only changes while the priority is empty.
  cell_cnt_t pg_desc_r[NUM_PAIRS];
  logic      rel_lossless;
  logic      pg_desc_add;

  assign rel_lossless = rel_queue && i_rel_lossless;
  assign pg_desc_add = w_adds && w_lossless_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        pg_desc_r[pair] <= '0;
      end
    end else begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        pg_desc_r[pair] <= pg_desc_r[pair] + cell_cnt_t'(pg_desc_add && w_pair_r == pair_t'(pair))
            - cell_cnt_t'(rel_lossless && rel_pair == pair_t'(pair));
      end
    end
  end

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pg_desc_out
    assign o_pg_desc[pair/NUM_CLASSES][pair%NUM_CLASSES] = pg_desc_r[pair];
  end

  // Counts of every (ingress port, priority) for flow control
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pg_occ
    assign o_pg_occ[pair/NUM_CLASSES][pair%NUM_CLASSES] = '{shared: share_r[pair], headroom: head_r[pair]};
  end

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_counts_out
    assign o_share[pair] = share_r[pair];
    assign o_head[pair]  = head_r[pair];
  end

  for (genvar pool = 0; pool < NUM_POOLS; pool++) begin : g_pool_out
    assign o_pool[pool] = pool_r[pool];
  end

  assign o_total    = total_r;
  assign o_desc     = desc_r;
  assign o_head_sum = head_sum_r;

`ifndef SYNTHESIS
  // Sums that the running totals must equal
  int head_total;
  int held_total;

  always_comb begin
    head_total = 0;
    held_total = 0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      head_total += int'(head_r[pair]);
    end
    for (int pool = 0; pool < NUM_POOLS; pool++) begin
      held_total += int'(pool_r[pool]);
    end
    held_total += head_total;
  end

  // Counts never go negative
  a_total_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(total_r) + int'(w_total_add) >= int'(rel_total_sub));

  a_desc_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(desc_r) + int'(w_adds) >= int'(rel_queue));

  // Totals
  a_head_sum_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(head_sum_r) == head_total);

  a_total_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(total_r) == held_total);

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pg_desc
    a_pg_desc_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rel_lossless && rel_pair == pair_t'(pair) |->
        pg_desc_r[pair] != '0 || (pg_desc_add && w_pair_r == pair_t'(pair)));
  end
`endif

endmodule
