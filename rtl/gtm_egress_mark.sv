// ECN marker on the beat writes of the egress. A marked copy gets CE in the
// ECN field of its IP header, and an IPv4 header gets its checksum updated by
// the RFC 1624 increment. The header can reach into the second beat, so when
// the type-of-service byte is in the first beat and the checksum in the second
// we keep the increment for that port until its second beat is written.
module gtm_egress_mark
  import gtm_pkg::*;
  import gtm_egress_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic      i_wr_valid,
    input  port_t     i_wr_port,
    input  logic      i_wr_first,
    input  ecn_mark_t i_wr_mark,
    input  data_t     i_wr_data,
    output data_t     o_wr_data
);

  localparam int BYTE_W = 8;
  localparam int POS_W = CELL_BYTES_W + 1;
  localparam int CHECKSUM_OFFSET = 10;
  localparam logic [BYTE_W-1:0] IPV4_CE = 8'h03;
  localparam logic [BYTE_W-1:0] IPV6_CE = 8'h30;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [CELL_BYTES_W-1:0] byte_idx_t;
  typedef logic [1:0] increment_t;

  // Second beat of each port, and the checksum increment it still owes
  logic [NUM_PORTS-1:0] second_r;
  increment_t [NUM_PORTS-1:0] owed_r;

  // Header bytes, counted from the start of this beat
  logic beat0;
  logic beat1;
  pos_t base;
  pos_t tos_pos;
  pos_t checksum_pos;
  logic tos_here;
  logic checksum_here;

  assign beat0 = i_wr_first;
  assign beat1 = !i_wr_first && second_r[i_wr_port];
  assign base = beat1 ? pos_t'(CELL_BYTES) : '0;
  assign tos_pos = pos_t'(i_wr_mark.hdr_offset) + pos_t'(1) - base;
  assign checksum_pos = pos_t'(i_wr_mark.hdr_offset) + pos_t'(CHECKSUM_OFFSET) - base;

  // A position below the base wraps to a large value, so one compare covers
  // both ends of the beat.
  assign tos_here = i_wr_mark.mark && (beat0 || beat1) && tos_pos < pos_t'(CELL_BYTES);
  assign checksum_here = i_wr_mark.mark && !i_wr_mark.ipv6 && (beat0 || beat1) &&
      checksum_pos < pos_t'(CELL_BYTES - 1);

  // Old fields
  logic [BYTE_W-1:0] tos_old;
  logic [2*BYTE_W-1:0] checksum_old;
  byte_idx_t tos_index;
  byte_idx_t checksum_index;
  byte_idx_t checksum_low_index;

  assign tos_index = tos_pos[CELL_BYTES_W-1:0];
  assign checksum_index = checksum_pos[CELL_BYTES_W-1:0];
  assign checksum_low_index = checksum_index + 1'b1;
  assign tos_old = i_wr_data[BYTE_W*tos_index+:BYTE_W];
  assign checksum_old = {
    i_wr_data[BYTE_W*checksum_index+:BYTE_W],
    i_wr_data[BYTE_W*checksum_low_index+:BYTE_W]
  };

  // RFC 1624 equation 3. Only the two ECN bits of the type-of-service byte
  // rise, so the word changes by 3 - ECN and the sum needs one end-around carry.
  increment_t increment;
  logic [2*BYTE_W:0] sum;
  logic [2*BYTE_W-1:0] checksum_new;

  assign increment = tos_here ? increment_t'(2'd3 - tos_old[1:0]) : owed_r[i_wr_port];
  assign sum = {1'b0, ~checksum_old} + (2 * BYTE_W + 1)'(increment);
  assign checksum_new = ~(sum[2*BYTE_W-1:0] + (2 * BYTE_W)'(sum[2*BYTE_W]));

  // Marked beat
  always_comb begin
    o_wr_data = i_wr_data;
    if (tos_here) begin
      o_wr_data[BYTE_W*tos_index+:BYTE_W] = tos_old | (i_wr_mark.ipv6 ? IPV6_CE : IPV4_CE);
    end
    if (checksum_here) begin
      o_wr_data[BYTE_W*checksum_index+:BYTE_W] = checksum_new[2*BYTE_W-1:BYTE_W];
      o_wr_data[BYTE_W*checksum_low_index+:BYTE_W] = checksum_new[BYTE_W-1:0];
    end
  end

  // Per-port beat position and owed increment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_r <= '0;
      owed_r   <= '0;
    end else if (i_wr_valid) begin
      second_r[i_wr_port] <= i_wr_first;
      owed_r[i_wr_port]   <= tos_here && !checksum_here && !i_wr_mark.ipv6 ? increment : '0;
    end
  end

`ifndef SYNTHESIS
  // The gate never passes a mark for a checksum across the beats
  a_checksum_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && beat0 && i_wr_mark.mark && !i_wr_mark.ipv6 |->
      int'(i_wr_mark.hdr_offset) != IPV4_SPLIT_OFFSET);

  a_owed_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && beat1 && owed_r[i_wr_port] != '0 |-> checksum_here);
`endif

endmodule
