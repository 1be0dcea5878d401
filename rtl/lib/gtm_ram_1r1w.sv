// RAM with one read and one write port and a read latency of one cycle. Arrays
// of up to 4,096 bits are flip-flops. Larger ones are a plain array in
// simulation and, when the synthesis flow defines GTM_MACROS, are tiled in
// depth and width onto the PDK's register file macros of the shape that wastes
// least. An entry of at most half a macro word shares the word with others and
// is written under the macro's write mask. An entry that fills macro words
// badly is split into two columns, each tiled and packed on its own. The read
// data is valid only in the cycle after a read.
module gtm_ram_1r1w #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  // A read and a write of one address in one cycle return the old data.

  localparam int FLOP_MAX_BITS = 4096;

`ifdef GTM_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_ENABLED && DEPTH * WIDTH > FLOP_MAX_BITS;

  localparam int NUM_MACROS = 3;

  // Fields of the macro table
  localparam logic [1:0] MACRO_DEPTH = 2'd0;
  localparam logic [1:0] MACRO_WIDTH = 2'd1;
  localparam logic [1:0] MACRO_SIZE_X = 2'd2;
  localparam logic [1:0] MACRO_SIZE_Y = 2'd3;

  // Macro shapes and LEF outlines in nm, in the order of the case below
  function automatic int macro_field(int index, logic [1:0] field);
    int row[4];
    case (index)
      0: row = '{128, 64, 8360, 33600};
      1: row = '{64, 64, 8360, 28000};
      default: row = '{32, 46, 6080, 16800};
    endcase
    return row[field];
  endfunction

  // We count the halo that the floorplan keeps around every macro, so a few
  // large tiles beat many small ones of the same density.
  localparam int MACRO_HALO = 2000;

  // Entries of the given width per macro word, a power of two so that the
  // slot is the low address bits
  function automatic int macro_pack(int index, int width);
    int pack = 1;
    while (pack * 2 * width <= macro_field(index, MACRO_WIDTH) && pack * 2 <= DEPTH) begin
      pack = pack * 2;
    end
    return pack;
  endfunction

  function automatic int column_tiles(int index, int width);
    int pack;
    int rows;
    int cols;
    pack = macro_pack(index, width);
    rows = ((DEPTH + pack - 1) / pack + macro_field(index, MACRO_DEPTH) - 1) /
        macro_field(index, MACRO_DEPTH);
    cols = (width * pack + macro_field(index, MACRO_WIDTH) - 1) / macro_field(index, MACRO_WIDTH);
    return rows * cols;
  endfunction

  function automatic longint column_area(int index, int width);
    int outline_x;
    int outline_y;
    outline_x = macro_field(index, MACRO_SIZE_X) + 2 * MACRO_HALO;
    outline_y = macro_field(index, MACRO_SIZE_Y) + 2 * MACRO_HALO;
    return longint'(column_tiles(index, width)) * longint'(outline_x) * longint'(outline_y);
  endfunction

  // Tile shape of least placed area for a column, fewer tiles on a tie
  function automatic int best_macro(int width);
    int     best = 0;
    longint best_area = column_area(0, width);
    int     best_tiles = column_tiles(0, width);
    for (int index = 1; index < NUM_MACROS; index++) begin
      longint area;
      int     tiles;
      area  = column_area(index, width);
      tiles = column_tiles(index, width);
      if (area < best_area || (area == best_area && tiles < best_tiles)) begin
        best = index;
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  // Width of the low column. An entry may be split into a low column of 1 to
  // 32 bits or of whole 64-bit words and a high column of the rest, when the
  // two columns on their own best shapes take less area than one.
  function automatic int low_width();
    int     best = WIDTH;
    longint best_area = column_area(best_macro(WIDTH), WIDTH);
    int     best_tiles = column_tiles(best_macro(WIDTH), WIDTH);
    for (int step = 0; step <= 6; step++) begin
      int     low;
      int     high;
      longint area;
      int     tiles;
      low = step < 6 ? 1 << step : WIDTH / 64 * 64;
      high = WIDTH - low;
      if (low > 0 && high > 0) begin
        area = column_area(best_macro(low), low) + column_area(best_macro(high), high);
        tiles = column_tiles(best_macro(low), low) + column_tiles(best_macro(high), high);
        if (area < best_area || (area == best_area && tiles < best_tiles)) begin
          best = low;
          best_area = area;
          best_tiles = tiles;
        end
      end
    end
    return best;
  endfunction

  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_size
    $error("gtm_ram_1r1w needs DEPTH of at least 2 and WIDTH of at least 1");
  end

  if (USE_MACROS) begin : g_macro
    localparam int LOW_W = low_width();
    localparam int NUM_COLUMNS = LOW_W < WIDTH ? 2 : 1;

    for (genvar column = 0; column < NUM_COLUMNS; column++) begin : g_column
      localparam int OFFSET = column == 0 ? 0 : LOW_W;
      localparam int COLUMN_W = column == 0 ? LOW_W : WIDTH - LOW_W;
      localparam int MACRO = best_macro(COLUMN_W);
      localparam int TILE_DEPTH = macro_field(MACRO, MACRO_DEPTH);
      localparam int TILE_WIDTH = macro_field(MACRO, MACRO_WIDTH);
      localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam int PACK = macro_pack(MACRO, COLUMN_W);
      localparam int SLOT_W = PACK > 1 ? $clog2(PACK) : 1;
      localparam int WORD_W = COLUMN_W * PACK;
      localparam int WORDS = (DEPTH + PACK - 1) / PACK;
      localparam int WORD_ADDR_W = ADDR_W - (PACK > 1 ? SLOT_W : 0);
      localparam int ROWS = (WORDS + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam int COLS = (WORD_W + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
      localparam int WIDE_W = COLS * TILE_WIDTH;

      logic [COLUMN_W-1:0] column_wdata;
      logic [COLUMN_W-1:0] column_rdata;
      logic [WORD_ADDR_W-1:0] word_raddr;
      logic [WORD_ADDR_W-1:0] word_waddr;
      logic [SLOT_W-1:0] read_slot;
      logic [SLOT_W-1:0] write_slot;
      logic [SLOT_W-1:0] read_slot_r;
      logic [TILE_ADDR_W-1:0] tile_raddr;
      logic [TILE_ADDR_W-1:0] tile_waddr;
      logic [ROW_W-1:0] read_row;
      logic [ROW_W-1:0] write_row;
      logic [ROW_W-1:0] read_row_r;
      logic [WIDE_W-1:0] wdata_wide;
      logic [WIDE_W-1:0] wmask_wide;
      logic [WIDE_W-1:0] rdata_wide[2**ROW_W];

      assign column_wdata = i_wdata[OFFSET+:COLUMN_W];
      assign o_rdata[OFFSET+:COLUMN_W] = column_rdata;

      // Address split into word and slot
      if (PACK > 1) begin : g_packed
        assign word_raddr = i_raddr[ADDR_W-1:SLOT_W];
        assign word_waddr = i_waddr[ADDR_W-1:SLOT_W];
        assign read_slot  = i_raddr[SLOT_W-1:0];
        assign write_slot = i_waddr[SLOT_W-1:0];
      end else begin : g_unpacked
        assign word_raddr = i_raddr;
        assign word_waddr = i_waddr;
        assign read_slot  = '0;
        assign write_slot = '0;
      end

      // Word address split into tile row and tile address
      if (ROWS > 1) begin : g_rows
        assign tile_raddr = word_raddr[TILE_ADDR_W-1:0];
        assign tile_waddr = word_waddr[TILE_ADDR_W-1:0];
        assign read_row   = word_raddr[WORD_ADDR_W-1:TILE_ADDR_W];
        assign write_row  = word_waddr[WORD_ADDR_W-1:TILE_ADDR_W];
      end else begin : g_one_row
        assign tile_raddr = TILE_ADDR_W'(word_raddr);
        assign tile_waddr = TILE_ADDR_W'(word_waddr);
        assign read_row   = '0;
        assign write_row  = '0;
      end

      // The write data goes to every slot and the mask picks one
      always_comb begin
        wdata_wide = '0;
        wmask_wide = '0;
        for (int slot = 0; slot < PACK; slot++) begin
          wdata_wide[slot*COLUMN_W+:COLUMN_W] = column_wdata;
          wmask_wide[slot*COLUMN_W+:COLUMN_W] = {COLUMN_W{write_slot == SLOT_W'(slot)}};
        end
      end

      // Tiles
      for (genvar tile_row = 0; tile_row < 2 ** ROW_W; tile_row++) begin : g_row
        localparam logic [ROW_W-1:0] ROW_INDEX = ROW_W'(tile_row);

        if (tile_row >= ROWS) begin : g_absent
          assign rdata_wide[tile_row] = '0;
        end else begin : g_present
          logic row_re;
          logic row_we;

          assign row_re = i_re && read_row == ROW_INDEX;
          assign row_we = i_we && write_row == ROW_INDEX;

          for (genvar col = 0; col < COLS; col++) begin : g_col
            logic [TILE_WIDTH-1:0] tile_wdata;
            logic [TILE_WIDTH-1:0] tile_wmask;
            logic [TILE_WIDTH-1:0] tile_rdata;

            assign tile_wdata = wdata_wide[col*TILE_WIDTH+:TILE_WIDTH];
            assign tile_wmask = wmask_wide[col*TILE_WIDTH+:TILE_WIDTH];
            assign rdata_wide[tile_row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

            case (MACRO)
              0: begin : g_128x64
                fakeregfile_128x64 u_macro (
                    .rclk     (i_clk),
                    .wclk     (i_clk),
                    .ren_in   (row_re),
                    .raddr_in (tile_raddr),
                    .rdata_out(tile_rdata),
                    .wen_in   (row_we),
                    .waddr_in (tile_waddr),
                    .wdata_in (tile_wdata),
                    .wmask_in (tile_wmask)
                );
              end
              1: begin : g_64x64
                fakeregfile_64x64 u_macro (
                    .rclk     (i_clk),
                    .wclk     (i_clk),
                    .ren_in   (row_re),
                    .raddr_in (tile_raddr),
                    .rdata_out(tile_rdata),
                    .wen_in   (row_we),
                    .waddr_in (tile_waddr),
                    .wdata_in (tile_wdata),
                    .wmask_in (tile_wmask)
                );
              end
              2: begin : g_32x46
                fakeregfile_32x46 u_macro (
                    .rclk     (i_clk),
                    .wclk     (i_clk),
                    .ren_in   (row_re),
                    .raddr_in (tile_raddr),
                    .rdata_out(tile_rdata),
                    .wen_in   (row_we),
                    .waddr_in (tile_waddr),
                    .wdata_in (tile_wdata),
                    .wmask_in (tile_wmask)
                );
              end
            endcase
          end
        end
      end

      // Read row and slot, registered with the read
      always_ff @(posedge i_clk) begin
        if (i_re) begin
          read_row_r  <= read_row;
          read_slot_r <= read_slot;
        end
      end

      logic [WIDE_W-1:0] rdata_row;

      assign rdata_row = rdata_wide[read_row_r];

      if (PACK > 1) begin : g_read_slot
        logic [PACK-1:0][COLUMN_W-1:0] rdata_slots;

        assign rdata_slots  = rdata_row[WORD_W-1:0];
        assign column_rdata = rdata_slots[read_slot_r];
      end else begin : g_read_word
        logic unused_slot;

        assign column_rdata = rdata_row[COLUMN_W-1:0];
        assign unused_slot  = read_slot_r;
      end

      if (WIDE_W > WORD_W) begin : g_pad
        logic [WIDE_W-WORD_W-1:0] unused_rdata;

        assign unused_rdata = rdata_row[WIDE_W-1:WORD_W];
      end
    end

  end else begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

`ifdef SYNTHESIS
    assign o_rdata = rdata_r;
`else
    // Unknown outside the cycle after a read, as from the macros, so that a
    // user relying on a held value fails in simulation in every build.
    logic read_r;

    always_ff @(posedge i_clk) begin
      read_r <= i_re;
    end

    assign o_rdata = read_r ? rdata_r : 'x;
`endif
  end

`ifndef SYNTHESIS
  // The RAM has no reset, so the enables must stay known once they have been known
  a_re_known :
  assert property (@(posedge i_clk) !$isunknown(i_re) |=> !$isunknown(i_re));

  a_we_known :
  assert property (@(posedge i_clk) !$isunknown(i_we) |=> !$isunknown(i_we));

  a_raddr_known :
  assert property (@(posedge i_clk) i_re |-> !$isunknown(i_raddr));

  a_waddr_known :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_waddr));

  if (DEPTH < 2 ** ADDR_W) begin : g_range_check
    localparam logic [ADDR_W-1:0] LIMIT = ADDR_W'(DEPTH);

    a_raddr_range :
    assert property (@(posedge i_clk) i_re |-> i_raddr < LIMIT);

    a_waddr_range :
    assert property (@(posedge i_clk) i_we |-> i_waddr < LIMIT);
  end
`endif

endmodule
