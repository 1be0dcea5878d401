// Single-port RAM with a read latency of one cycle. Arrays of up to 4,096 bits
// are flip-flops. Larger ones are a plain array in simulation and, when the
// synthesis flow defines GTM_MACROS, are tiled in depth and width onto the
// PDK's single-port macros of the shape that wastes least. The read data is
// valid only in the cycle after a read, because the macros do not hold it.
module gtm_ram_sp #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int FLOP_MAX_BITS = 4096;

`ifdef GTM_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_ENABLED && DEPTH * WIDTH > FLOP_MAX_BITS;

  localparam int NUM_MACROS = 8;

  // Fields of the macro table
  localparam logic [1:0] MACRO_DEPTH = 2'd0;
  localparam logic [1:0] MACRO_WIDTH = 2'd1;
  localparam logic [1:0] MACRO_SIZE_X = 2'd2;
  localparam logic [1:0] MACRO_SIZE_Y = 2'd3;

  // Macro shapes and LEF outlines in nm, in the order of the case below
  function automatic int macro_field(int index, logic [1:0] field);
    int row[4];
    case (index)
      0: row = '{256, 256, 33250, 84000};
      1: row = '{2048, 39, 20330, 166600};
      2: row = '{128, 64, 16720, 21600};
      3: row = '{256, 32, 8360, 42000};
      4: row = '{256, 34, 8930, 42000};
      5: row = '{64, 21, 5510, 11200};
      6: row = '{64, 25, 13110, 6000};
      default: row = '{64, 28, 14630, 6000};
    endcase
    return row[field];
  endfunction

  // We count the halo that the floorplan keeps around every macro, so a few
  // large tiles beat many small ones of the same density.
  localparam int MACRO_HALO = 2000;

  // Tile shape of least placed area, fewer tiles on a tie
  function automatic int best_macro();
    longint best_area = 0;
    int best_tiles = 0;
    int best = 0;
    for (int index = 0; index < NUM_MACROS; index++) begin
      int     tile_depth;
      int     tile_width;
      int     rows;
      int     cols;
      int     outline_x;
      int     outline_y;
      longint area;
      tile_depth = macro_field(index, MACRO_DEPTH);
      tile_width = macro_field(index, MACRO_WIDTH);
      rows = (DEPTH + tile_depth - 1) / tile_depth;
      cols = (WIDTH + tile_width - 1) / tile_width;
      outline_x = macro_field(index, MACRO_SIZE_X) + 2 * MACRO_HALO;
      outline_y = macro_field(index, MACRO_SIZE_Y) + 2 * MACRO_HALO;
      area = longint'(rows * cols) * longint'(outline_x) * longint'(outline_y);
      if (index == 0 || area < best_area || (area == best_area && rows * cols < best_tiles)) begin
        best_area = area;
        best_tiles = rows * cols;
        best = index;
      end
    end
    return best;
  endfunction

  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_size
    $error("gtm_ram_sp needs DEPTH of at least 2 and WIDTH of at least 1");
  end

  if (USE_MACROS) begin : g_macro
    localparam int MACRO = best_macro();
    localparam int TILE_DEPTH = macro_field(MACRO, MACRO_DEPTH);
    localparam int TILE_WIDTH = macro_field(MACRO, MACRO_WIDTH);
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int WIDE_W = COLS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row_r;
    logic [WIDE_W-1:0] wdata_wide;
    logic [WIDE_W-1:0] rdata_wide[ROWS];

    // Address split
    if (ROWS > 1) begin : g_rows
      assign tile_addr = i_addr[TILE_ADDR_W-1:0];
      assign row = i_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign tile_addr = TILE_ADDR_W'(i_addr);
      assign row = '0;
    end

    assign wdata_wide = WIDE_W'(i_wdata);

    // Tiles
    for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
      localparam logic [ROW_W-1:0] ROW_INDEX = ROW_W'(tile_row);

      logic row_en;

      assign row_en = i_en && row == ROW_INDEX;

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_wide[col*TILE_WIDTH+:TILE_WIDTH];
        assign rdata_wide[tile_row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (MACRO)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

    // Read row, registered with the read
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        read_row_r <= row;
      end
    end

    logic [WIDE_W-1:0] rdata_row;

    assign rdata_row = rdata_wide[read_row_r];
    assign o_rdata   = rdata_row[WIDTH-1:0];

    if (WIDE_W > WIDTH) begin : g_pad
      logic [WIDE_W-WIDTH-1:0] unused_rdata;

      assign unused_rdata = rdata_row[WIDE_W-1:WIDTH];
    end

  end else begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

`ifdef SYNTHESIS
    assign o_rdata = rdata_r;
`else
    // Unknown outside the cycle after a read, as from the macros, so that a
    // user relying on a held value fails in simulation in every build.
    logic read_r;

    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
    end

    assign o_rdata = read_r ? rdata_r : 'x;
`endif
  end

`ifndef SYNTHESIS
  // The RAM has no reset, so the enable must stay known once it has been known
  a_en_known :
  assert property (@(posedge i_clk) !$isunknown(i_en) |=> !$isunknown(i_en));

  a_access_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));

  a_we_with_en :
  assert property (@(posedge i_clk) i_we |-> i_en);

  if (DEPTH < 2 ** ADDR_W) begin : g_range_check
    localparam logic [ADDR_W-1:0] LIMIT = ADDR_W'(DEPTH);

    a_addr_range :
    assert property (@(posedge i_clk) i_en |-> i_addr < LIMIT);
  end
`endif

endmodule
