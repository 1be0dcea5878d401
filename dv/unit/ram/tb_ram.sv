// Random traffic on RAM wrappers of many shapes, checked against a model. Run it
// with and without GTM_MACROS to compare the tiled and the behavioural builds.
module tb_ram;

  localparam int CYCLES = 50000;
  localparam int MIN_CHECKS = 1000;
  localparam int MIN_COLLISIONS = 100;

  // Single-port shapes and the macro each should be tiled onto (-1: flip-flops)
  localparam int NUM_SP = 10;
  localparam int SP_DEPTH[NUM_SP] = '{512, 4096, 128, 1000, 200, 300, 192, 192, 64, 64};
  localparam int SP_WIDTH[NUM_SP] = '{256, 12, 256, 70, 34, 21, 25, 28, 512, 48};
  localparam int SP_MACRO[NUM_SP] = '{0, 1, 2, 3, 4, 5, 6, 7, 7, -1};

  // One-read one-write shapes, likewise, with the width of the low column and
  // the macro of the high column where the entry is split (-1: one column).
  // The narrow ones share macro words. From the pending dequeues on, the rows
  // are the RAMs of the design in the full and the reduced build, each shape
  // once.
  localparam int NUM_RF = 48;
  localparam int RF_DEPTH[NUM_RF] = '{
      4096, 200, 64, 32, 100, 16384, 1000, 4096, 300,
      1024, 4096, 4096, 4096, 16384, 512, 512, 2048, 16384,
      4096, 8192, 4096, 4096, 8192, 4096, 128, 8192, 4096,
      4096, 4096, 1024, 4096, 128, 128, 128, 2048, 512,
      1024, 512, 2048, 512, 512, 512, 1024, 512, 1024,
      512, 512, 512
  };
  localparam int RF_WIDTH[NUM_RF] = '{
      12, 100, 128, 200, 30, 14, 9, 5, 70,
      65, 17, 86, 83, 46, 86, 83, 46, 28,
      128, 46, 28, 29, 28, 43, 1088, 14, 23,
      15, 7, 16, 4, 118, 51, 19, 28, 128,
      43, 9, 14, 28, 29, 43, 22, 23, 11,
      17, 15, 12
  };
  localparam int RF_MACRO[NUM_RF] = '{
      0, 0, 1, 2, -1, 0, 2, 1, 1,
      2, 1, 0, 0, 0, 0, 0, 0, 0,
      0, 0, 0, 0, 0, 0, 0, 0, 0,
      0, 0, 0, 0, 0, 0, -1, 0, 0,
      0, 0, 0, 0, 0, 0, 0, 1, 1,
      2, 0, 0
  };
  localparam int RF_LOW_W[NUM_RF] = '{
      4, 100, 128, 200, 30, 14, 1, 1, 8,
      1, 1, 32, 32, 16, 32, 32, 16, 28,
      128, 16, 28, 29, 28, 16, 1088, 14, 8,
      15, 7, 16, 4, 118, 51, 19, 28, 128,
      16, 9, 14, 28, 29, 16, 8, 8, 4,
      1, 15, 12
  };
  localparam int RF_HIGH_MACRO[NUM_RF] = '{
      0, -1, -1, -1, -1, -1, 0, 0, 0,
      0, 0, 0, 0, 0, 0, 0, 0, -1,
      -1, 0, -1, -1, -1, 0, -1, -1, 0,
      -1, -1, -1, -1, -1, -1, -1, -1, -1,
      0, -1, -1, -1, -1, 0, 0, 0, 0,
      0, -1, -1
  };

  // Cycles of the sweep that follows the random traffic
  function automatic int deepest_rf();
    int depth = 0;
    for (int shape = 0; shape < NUM_RF; shape++) begin
      if (RF_DEPTH[shape] > depth) depth = RF_DEPTH[shape];
    end
    return depth;
  endfunction

  localparam int SWEEP_CYCLES = deepest_rf() + 4;

  logic clk;
  int cycle;
  logic [NUM_SP-1:0] sp_failed;
  logic [NUM_RF-1:0] rf_failed;

  initial begin
    cycle = 0;
    clk   = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == CYCLES + SWEEP_CYCLES + 1) begin
      $display("tb_ram: %0d cycles and a sweep of %0d on %0d shapes", CYCLES, SWEEP_CYCLES,
               NUM_SP + NUM_RF);
      if (sp_failed == '0 && rf_failed == '0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED");
      end
      $finish;
    end
  end

  // Single-port RAMs
  for (genvar shape = 0; shape < NUM_SP; shape++) begin : g_sp
    localparam int DEPTH = SP_DEPTH[shape];
    localparam int WIDTH = SP_WIDTH[shape];
    localparam int ADDR_W = $clog2(DEPTH);
    localparam int WORDS = (WIDTH + 31) / 32;

    logic              en;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic [ WIDTH-1:0] wdata;
    logic [ WIDTH-1:0] rdata;
    logic [ WIDTH-1:0] model          [DEPTH];
    logic              check_r;
    logic [ WIDTH-1:0] expect_r;
    int                checks;
    int                same_address;
    logic              traffic_failed;
    logic              macro_failed;

    function automatic logic [WIDTH-1:0] random_data();
      logic [WIDTH-1:0] data = '0;
      for (int word = 0; word < WORDS; word++) begin
        data = (data << 32) | WIDTH'($urandom);
      end
      return data;
    endfunction

    gtm_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (clk),
        .i_en   (en),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );

    initial begin
      en = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      check_r = 1'b0;
      checks = 0;
      traffic_failed = 1'b0;
      same_address = 0;
    end

    always @(posedge clk) begin
      // Read of the previous cycle
      if (check_r) begin
        checks <= checks + 1;
        assert (rdata === expect_r)
        else begin
          traffic_failed <= 1'b1;
          $error("sp %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rdata, expect_r);
        end
      end

      check_r  <= en && !we && cycle > DEPTH;
      expect_r <= model[addr];
      if (en && we) begin
        model[addr] <= wdata;
      end

      // Fill every word first, then random traffic with some locality
      if (cycle < DEPTH) begin
        en   <= 1'b1;
        we   <= 1'b1;
        addr <= ADDR_W'(cycle);
      end else begin
        logic enable;
        enable = $urandom_range(0, 9) < 8;
        en <= enable;
        we <= enable && $urandom_range(0, 9) < 4;
        if ($urandom_range(0, 9) < 3) begin
          same_address <= same_address + 1;
        end else begin
          addr <= ADDR_W'($urandom_range(0, DEPTH - 1));
        end
      end
      wdata <= random_data();

      if (cycle == CYCLES) begin
        $display("sp %0dx%0d (macro %0d): %0d reads checked, %0d repeated addresses", DEPTH, WIDTH,
                 SP_MACRO[shape], checks, same_address);
        assert (checks >= MIN_CHECKS)
        else begin
          traffic_failed <= 1'b1;
          $error("sp %0dx%0d: only %0d reads checked", DEPTH, WIDTH, checks);
        end
      end
    end

`ifdef GTM_MACROS
    if (SP_MACRO[shape] >= 0) begin : g_expect_macro
      initial begin
        macro_failed = 1'b0;
        assert (u_dut.g_macro.MACRO == SP_MACRO[shape])
        else begin
          macro_failed = 1'b1;
          $error("sp %0dx%0d: macro %0d, expected %0d", DEPTH, WIDTH, u_dut.g_macro.MACRO,
                 SP_MACRO[shape]);
        end
      end
    end else begin : g_no_macro
      assign macro_failed = 1'b0;
    end
`else
    assign macro_failed = 1'b0;
`endif

    assign sp_failed[shape] = traffic_failed || macro_failed;
  end

  // One-read one-write RAMs
  for (genvar shape = 0; shape < NUM_RF; shape++) begin : g_rf
    localparam int DEPTH = RF_DEPTH[shape];
    localparam int WIDTH = RF_WIDTH[shape];
    localparam int ADDR_W = $clog2(DEPTH);
    localparam int WORDS = (WIDTH + 31) / 32;

    logic              re;
    logic [ADDR_W-1:0] raddr;
    logic [ WIDTH-1:0] rdata;
    logic              we;
    logic [ADDR_W-1:0] waddr;
    logic [ WIDTH-1:0] wdata;
    logic [ WIDTH-1:0] model          [DEPTH];
    logic              check_r;
    logic [ WIDTH-1:0] expect_r;
    int                checks;
    int                collisions;
    int                neighbours;
    int                back_to_back;
    logic              wrote_r;
    logic [ADDR_W-1:0] last_waddr_r;
    logic              sweep_read;
    logic              sweep_check_r;
    int                sweep_checks;
    int                sweep_last;
    logic              traffic_failed;
    logic              macro_failed;

    function automatic logic [WIDTH-1:0] random_data();
      logic [WIDTH-1:0] data = '0;
      for (int word = 0; word < WORDS; word++) begin
        data = (data << 32) | WIDTH'($urandom);
      end
      return data;
    endfunction

    gtm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (clk),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(rdata),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata)
    );

    initial begin
      re = 1'b0;
      raddr = '0;
      we = 1'b0;
      waddr = '0;
      wdata = '0;
      check_r = 1'b0;
      checks = 0;
      traffic_failed = 1'b0;
      collisions = 0;
      neighbours = 0;
      back_to_back = 0;
      wrote_r = 1'b0;
      last_waddr_r = '0;
      sweep_read = 1'b0;
      sweep_check_r = 1'b0;
      sweep_checks = 0;
      sweep_last = -1;
    end

    always @(posedge clk) begin
      // Read of the previous cycle, old data on a collision
      if (check_r) begin
        checks <= checks + 1;
        if (sweep_check_r) begin
          sweep_checks <= sweep_checks + 1;
        end
        assert (rdata === expect_r)
        else begin
          traffic_failed <= 1'b1;
          $error("1r1w %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rdata, expect_r);
        end
      end

      check_r  <= re && cycle > DEPTH;
      sweep_check_r <= re && sweep_read;
      if (re && sweep_read) begin
        sweep_last <= int'(raddr);
      end
      expect_r <= model[raddr];
      if (we) begin
        model[waddr] <= wdata;
      end
      if (re && we && raddr == waddr && cycle > DEPTH) begin
        collisions <= collisions + 1;
      end
      if (re && we && raddr == (waddr ^ ADDR_W'(1)) && cycle > DEPTH) begin
        neighbours <= neighbours + 1;
      end
      if (re && wrote_r && raddr == last_waddr_r && cycle > DEPTH) begin
        back_to_back <= back_to_back + 1;
      end
      wrote_r <= we;
      last_waddr_r <= waddr;

      // Fill every word first, then random traffic with frequent collisions,
      // then the sweep
      sweep_read <= 1'b0;
      if (cycle < DEPTH) begin
        re <= 1'b0;
        we <= 1'b1;
        waddr <= ADDR_W'(cycle);
      end else if (cycle >= CYCLES + DEPTH) begin
        re <= 1'b0;
        we <= 1'b0;
      end else if (cycle >= CYCLES) begin
        // Every entry read once in address order, the last included, beside a
        // write of the entry itself, of its neighbour in the macro word or of
        // the entry read next
        logic [ADDR_W-1:0] address;
        address = ADDR_W'(cycle - CYCLES);
        re <= 1'b1;
        raddr <= address;
        sweep_read <= 1'b1;
        we <= 1'b1;
        case ($urandom_range(0, 2))
          0:       waddr <= address;
          1:       waddr <= (32'(address) ^ 1) < DEPTH ? address ^ ADDR_W'(1) : address;
          default: waddr <= 32'(address) + 1 < DEPTH ? address + 1'b1 : address;
        endcase
      end else begin
        logic [ADDR_W-1:0] address;
        // Some writes go to the entry written or read in the cycle before
        case ($urandom_range(0, 9))
          0:       address = waddr;
          1:       address = raddr;
          default: address = ADDR_W'($urandom_range(0, DEPTH - 1));
        endcase
        re <= $urandom_range(0, 9) < 7;
        we <= $urandom_range(0, 9) < 6;
        waddr <= address;
        // Reads of the written entry and of its neighbour, which may share its macro word
        case ($urandom_range(0, 9))
          0, 1, 2: raddr <= address;
          3, 4:    raddr <= (32'(address) ^ 1) < DEPTH ? address ^ ADDR_W'(1) : address;
          default: raddr <= ADDR_W'($urandom_range(0, DEPTH - 1));
        endcase
      end
      wdata <= random_data();

      if (cycle == CYCLES + SWEEP_CYCLES) begin
        $display("1r1w %0dx%0d (macro %0d, low %0d bits, high macro %0d): %0d reads checked, %0d collisions, %0d next to a write, %0d after a write, %0d of %0d entries swept",
                 DEPTH, WIDTH, RF_MACRO[shape], RF_LOW_W[shape], RF_HIGH_MACRO[shape], checks,
                 collisions, neighbours, back_to_back, sweep_checks, DEPTH);
        assert (checks >= MIN_CHECKS && collisions >= MIN_COLLISIONS &&
                neighbours >= MIN_COLLISIONS && back_to_back >= MIN_COLLISIONS)
        else begin
          traffic_failed <= 1'b1;
          $error("1r1w %0dx%0d: only %0d reads, %0d collisions, %0d neighbours and %0d reads after a write checked",
                 DEPTH, WIDTH, checks, collisions, neighbours, back_to_back);
        end
        assert (sweep_checks == DEPTH && sweep_last == DEPTH - 1)
        else begin
          traffic_failed <= 1'b1;
          $error("1r1w %0dx%0d: the sweep checked %0d of %0d entries and ended at %0d", DEPTH, WIDTH,
                 sweep_checks, DEPTH, sweep_last);
        end
      end
    end

`ifdef GTM_MACROS
    if (RF_MACRO[shape] >= 0) begin : g_expect_macro
      logic low_failed;
      logic high_failed;

      initial begin
        low_failed = 1'b0;
        assert (u_dut.g_macro.LOW_W == RF_LOW_W[shape] &&
                u_dut.g_macro.NUM_COLUMNS == (RF_HIGH_MACRO[shape] >= 0 ? 2 : 1) &&
                u_dut.g_macro.g_column[0].MACRO == RF_MACRO[shape])
        else begin
          low_failed = 1'b1;
          $error("1r1w %0dx%0d: low column of %0d bits on macro %0d, expected %0d bits on %0d",
                 DEPTH, WIDTH, u_dut.g_macro.LOW_W, u_dut.g_macro.g_column[0].MACRO,
                 RF_LOW_W[shape], RF_MACRO[shape]);
        end
      end

      if (RF_HIGH_MACRO[shape] >= 0) begin : g_expect_high
        initial begin
          high_failed = 1'b0;
          assert (u_dut.g_macro.g_column[1].MACRO == RF_HIGH_MACRO[shape])
          else begin
            high_failed = 1'b1;
            $error("1r1w %0dx%0d: high column on macro %0d, expected %0d", DEPTH, WIDTH,
                   u_dut.g_macro.g_column[1].MACRO, RF_HIGH_MACRO[shape]);
          end
        end
      end else begin : g_one_column
        assign high_failed = 1'b0;
      end

      assign macro_failed = low_failed || high_failed;
    end else begin : g_no_macro
      assign macro_failed = 1'b0;
    end
`else
    assign macro_failed = 1'b0;
`endif

    assign rf_failed[shape] = traffic_failed || macro_failed;
  end

endmodule
