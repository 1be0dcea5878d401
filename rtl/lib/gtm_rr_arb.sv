// Round-robin arbiter with a combinational grant. The first requester at or
// after the pointer wins, wrapping around, and i_advance moves the pointer past
// the winner. The pointer is kept as a mask of the requesters at or after it,
// and every search is a log-depth prefix OR, so 128 requesters fit in a cycle.
module gtm_rr_arb #(
    parameter int N = 4
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [        N-1:0] i_req,
    input  logic                 i_advance,
    output logic                 o_valid,
    output logic [        N-1:0] o_grant,
    output logic [$clog2(N)-1:0] o_grant_idx
);

  localparam int IDX_W = $clog2(N);

  if (N < 2) begin : g_bad_size
    $error("gtm_rr_arb needs N of at least 2");
  end

  // Every bit at or above a set bit, in log2(N) levels of OR
  function automatic logic [N-1:0] fill_up(logic [N-1:0] vector);
    logic [N-1:0] result;
    result = vector;
    for (int shift = 1; shift < N; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // Requesters whose index has the given bit set
  function automatic logic [N-1:0] index_bit_mask(int bit_index);
    logic [N-1:0] mask;
    for (int requester = 0; requester < N; requester++) begin
      mask[requester] = requester % 2 ** (bit_index + 1) >= 2 ** bit_index;
    end
    return mask;
  endfunction

  logic [N-1:0] mask_r;
  logic [N-1:0] mask_nxt;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] wrapped_grant;

  // Grant
  assign masked_req = i_req & mask_r;
  assign masked_grant = masked_req & ~(fill_up(masked_req) << 1);
  assign wrapped_grant = i_req & ~(fill_up(i_req) << 1);

  assign o_valid = |i_req;
  assign o_grant = |masked_req ? masked_grant : wrapped_grant;

  for (genvar bit_index = 0; bit_index < IDX_W; bit_index++) begin : g_idx
    assign o_grant_idx[bit_index] = |(o_grant & index_bit_mask(bit_index));
  end

  // Pointer, just past the winner. Past the last requester the mask is empty,
  // and the next search wraps to the first.
  always_comb begin
    mask_nxt = mask_r;
    if (i_advance && o_valid) begin
      mask_nxt = fill_up(o_grant) << 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else begin
      mask_r <= mask_nxt;
    end
  end

`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_req, i_advance}));

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  a_request_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_req |-> $onehot(o_grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  a_valid_iff_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == |o_grant);

  a_idx_matches_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_grant[o_grant_idx]);

  a_advance_with_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> o_valid);

  // The pointer mask is a run of ones from the pointer up, or empty
  a_mask_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((mask_r << 1) & ~mask_r) == '0);
`endif

endmodule
