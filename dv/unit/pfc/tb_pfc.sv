// Flow control unit testbench: pause timers against a model that counts the
// bit times still owed, and XOFF against the rule on random counts
module tb_pfc;
  import gtm_pkg::*;

  localparam longint QUANTUM_UNITS = 217600;
  localparam int SPEED_MAX = 217599;
  localparam int NUM_SPEEDS = 4;
  localparam int SPEEDS[NUM_SPEEDS] = '{25000, 50000, 100000, 200000};
  localparam int NUM_CELLS_DEFAULT = 16384;

  int unsigned cycles_random;
  int unsigned sweep_frames;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  cfg_t cfg;
  logic [NUM_PORTS-1:0] rx_valid;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] rx_enable;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][QUANTA_W-1:0] rx_quanta;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pause;
  pg_occ_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] pg_occ;
  cell_cnt_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] pg_desc;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] xoff;
  logic win_valid;
  win_req_t win_req;
  logic win_ready;
  win_rsp_t win_rsp;

  gtm_pfc dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_pfc_rx_valid (rx_valid),
      .i_pfc_rx_enable(rx_enable),
      .i_pfc_rx_quanta(rx_quanta),
      .o_pause        (pause),
      .i_pg_occ       (pg_occ),
      .i_pg_desc      (pg_desc),
      .o_pfc_xoff     (xoff),
      .i_win_valid    (win_valid),
      .i_win_req      (win_req),
      .o_win_ready    (win_ready),
      .o_win_rsp      (win_rsp)
  );

  int errors = 0;
  longint cycle = 0;

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  // Reference model. Settings change at the edge that ends the window
  // request's cycle, and every frame is applied at the edge after the cycle
  // that follows it, with the settings of that cycle.
  longint speed_m[NUM_PORTS];
  bit [NUM_CLASSES-1:0] pause_en_m[NUM_PORTS];
  bit paused_m[NUM_PORTS][NUM_CLASSES];
  longint owed_m[NUM_PORTS][NUM_CLASSES];
  bit xoff_m[NUM_PORTS][NUM_CLASSES];

  bit frame_d1[NUM_PORTS];
  bit [NUM_CLASSES-1:0] enable_d1[NUM_PORTS];
  int quanta_d1[NUM_PORTS][NUM_CLASSES];

  task automatic model_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      speed_m[p] = 100000;
      pause_en_m[p] = '1;
      frame_d1[p] = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        paused_m[p][c] = 0;
        owed_m[p][c] = 0;
        xoff_m[p][c] = 0;
      end
    end
  endtask

  // Sample everything the unit sees in this cycle and step the model to the
  // next one
  bit in_reset = 1;

  always @(posedge clk) begin
    cycle++;
    in_reset = !rst_n;
    if (!rst_n) begin
      model_reset();
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          bit rise;
          bit fall;
          if (frame_d1[p] && enable_d1[p][c] && pause_en_m[p][c]) begin
            paused_m[p][c] = quanta_d1[p][c] != 0;
            owed_m[p][c] = longint'(quanta_d1[p][c]) * QUANTUM_UNITS - speed_m[p];
          end else if (!pause_en_m[p][c]) begin
            paused_m[p][c] = 0;
          end else if (paused_m[p][c]) begin
            if (owed_m[p][c] <= 0) paused_m[p][c] = 0;
            else owed_m[p][c] -= speed_m[p];
          end

          rise = pg_occ[p][c].headroom != 0 || pg_occ[p][c].shared >= cfg.prio[c].xoff ||
              pg_desc[p][c] >= cfg.prio[c].xoff;
          fall = pg_occ[p][c].headroom == 0 && pg_occ[p][c].shared <= cfg.prio[c].xon &&
              pg_desc[p][c] <= cfg.prio[c].xon;
          xoff_m[p][c] = cfg.prio[c].lossless && (rise || (xoff_m[p][c] && !fall));
        end
        frame_d1[p] = rx_valid[p];
        enable_d1[p] = rx_enable[p];
        for (int c = 0; c < NUM_CLASSES; c++) quanta_d1[p][c] = rx_quanta[p][c];
      end
      if (win_valid && win_req.write && win_req.wdata[17:0] <= SPEED_MAX) begin
        speed_m[win_req.addr[5:2]] = win_req.wdata[17:0];
        pause_en_m[win_req.addr[5:2]] = win_req.wdata[31:24];
      end
    end
  end

  // Compare in the middle of every cycle
  longint pause_checks = 0;
  longint xoff_checks = 0;
  always @(negedge clk) begin
    if (!in_reset) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (pause[p][c] !== paused_m[p][c]) begin
            fail($sformatf("pause of port %0d priority %0d is %b, model %b", p, c, pause[p][c],
                           paused_m[p][c]));
          end
          if (xoff[p][c] !== xoff_m[p][c]) begin
            fail($sformatf("xoff of port %0d priority %0d is %b, model %b", p, c, xoff[p][c],
                           xoff_m[p][c]));
          end
        end
      end
      pause_checks++;
      xoff_checks++;
    end else if (pause !== '0 || xoff !== '0) begin
      fail("pause or xoff high in reset");
    end
  end

  // Drivers, all changed on the falling edge
  task automatic idle_inputs();
    rx_valid = '0;
    win_valid = 1'b0;
  endtask

  task automatic step(int n = 1);
    repeat (n) begin
      @(negedge clk);
      idle_inputs();
    end
  endtask

  task automatic send_frame(int p, logic [NUM_CLASSES-1:0] enable, int quanta[NUM_CLASSES]);
    rx_valid[p] = 1'b1;
    rx_enable[p] = enable;
    for (int c = 0; c < NUM_CLASSES; c++) rx_quanta[p][c] = QUANTA_W'(quanta[c]);
  endtask

  task automatic send_one(int p, int c, int quanta);
    int q[NUM_CLASSES];
    for (int k = 0; k < NUM_CLASSES; k++) q[k] = $urandom_range(0, 65535);
    q[c] = quanta;
    send_frame(p, NUM_CLASSES'(1) << c, q);
  endtask

  // Window access as the register block makes it: one request cycle, then
  // wait for the answer
  task automatic win_access(bit write, int p, logic [31:0] wdata, output win_rsp_t rsp);
    int wait_cycles = 0;
    win_valid = 1'b1;
    win_req.write = write;
    win_req.addr = 16'h0140 + 16'(4 * p);
    win_req.wdata = wdata;
    step();
    while (!win_ready) begin
      step();
      if (++wait_cycles > 1000) begin
        fail("window never answered");
        break;
      end
    end
    rsp = win_rsp;
    step();
  endtask

  task automatic write_port(int p, int speed, logic [NUM_CLASSES-1:0] enable);
    win_rsp_t rsp;
    win_access(1, p, {enable, 6'b0, 18'(speed)}, rsp);
    if (rsp.error) fail($sformatf("write of speed %0d to port %0d refused", speed, p));
  endtask

  task automatic check_read(int p);
    win_rsp_t rsp;
    logic [31:0] expect_word;
    expect_word = {pause_en_m[p], 6'b0, 18'(speed_m[p])};
    win_access(0, p, 32'hDEAD_BEEF, rsp);
    if (rsp.error || rsp.rdata !== expect_word) begin
      fail($sformatf("read of port %0d gave %h (error %b), expected %h", p, rsp.rdata, rsp.error,
                     expect_word));
    end
  endtask

  // Pause length of one timer, from the frame cycle to the first cycle it is
  // clear, minus two: the n of the expiry rule
  function automatic longint exact_ceiling(longint quanta, longint speed);
    return (quanta * QUANTUM_UNITS + speed - 1) / speed;
  endfunction

  task automatic measure_pause(int p, int c, int quanta, output longint n);
    longint start;
    send_one(p, c, quanta);
    start = cycle;
    step();
    while (!pause[p][c] && cycle < start + 4) step();
    while (pause[p][c]) step();
    n = cycle - start - 2;
  endtask

  // Directed: expiry at 25, 50, 100 and 200 Gb/s, short and long pauses
  task automatic directed_expiry();
    int quanta_list[4] = '{1, 100, 4096, 65535};
    for (int s = 0; s < NUM_SPEEDS; s++) write_port(s, SPEEDS[s], '1);
    foreach (quanta_list[k]) begin
      longint n[NUM_SPEEDS];
      longint start;
      bit done[NUM_SPEEDS];
      int num_done = 0;
      for (int s = 0; s < NUM_SPEEDS; s++) begin
        send_one(s, 3, quanta_list[k]);
        done[s] = 0;
      end
      start = cycle;
      step(2);
      while (num_done < NUM_SPEEDS) begin
        for (int s = 0; s < NUM_SPEEDS; s++) begin
          if (!done[s] && !pause[s][3]) begin
            done[s] = 1;
            num_done++;
            n[s] = cycle - start - 2;
          end
        end
        step();
      end
      for (int s = 0; s < NUM_SPEEDS; s++) begin
        longint expect_n = exact_ceiling(quanta_list[k], SPEEDS[s]);
        real exact = real'(quanta_list[k]) * real'(QUANTUM_UNITS) / real'(SPEEDS[s]);
        $display("MEASURED pfc expiry at %0d Gb/s, %0d quanta: %0d cycles, exact %.3f, late by %.3f",
                 SPEEDS[s] / 1000, quanta_list[k], n[s], exact, real'(n[s]) - exact);
        if (n[s] != expect_n) fail($sformatf("pause lasted %0d cycles, expected %0d", n[s], expect_n));
        if (real'(n[s]) - exact < 0.0 || real'(n[s]) - exact >= 1.0) fail("expiry not within one cycle");
      end
    end
  endtask

  // Expiry at every accumulator phase: one port per speed sends a frame as
  // soon as the last pause ends, after a random gap, until every phase that
  // the speed can reach has started a pause
  task automatic phase_sweep();
    bit seen[NUM_SPEEDS][int];
    longint start[NUM_SPEEDS];
    int gap[NUM_SPEEDS];
    int quanta[NUM_SPEEDS];
    int phases[NUM_SPEEDS];
    int frames = 0;
    real worst_late = 0.0;
    real worst_early = 1.0;
    for (int s = 0; s < NUM_SPEEDS; s++) begin
      longint g = QUANTUM_UNITS;
      longint b = SPEEDS[s];
      while (b != 0) begin
        longint t = g % b;
        g = b;
        b = t;
      end
      phases[s] = int'(QUANTUM_UNITS / g);
      write_port(4 + s, SPEEDS[s], '1);
      start[s] = -1;
      gap[s] = 0;
    end
    while (frames < sweep_frames) begin
      bit all_seen = 1;
      for (int s = 0; s < NUM_SPEEDS; s++) begin
        int p = 4 + s;
        if (start[s] < 0) begin
          if (gap[s] > 0) begin
            gap[s]--;
          end else begin
            quanta[s] = $urandom_range(0, 3) == 0 ? $urandom_range(1, 300) : $urandom_range(1, 3);
            send_one(p, s, quanta[s]);
            start[s] = cycle;
            seen[s][int'(dut.phase_r[p])] = 1;
            frames++;
          end
        end else if (cycle >= start[s] + 2 && !pause[p][s]) begin
          longint n = cycle - start[s] - 2;
          real late = real'(n) - real'(quanta[s]) * real'(QUANTUM_UNITS) / real'(SPEEDS[s]);
          if (n != exact_ceiling(quanta[s], SPEEDS[s])) begin
            fail($sformatf("at %0d Mb/s, %0d quanta lasted %0d cycles", SPEEDS[s], quanta[s], n));
          end
          if (late > worst_late) worst_late = late;
          if (late < worst_early) worst_early = late;
          start[s] = -1;
          gap[s] = $urandom_range(0, 5);
        end
        if (seen[s].num() < phases[s]) all_seen = 0;
      end
      step();
      if (all_seen) break;
    end
    for (int s = 0; s < NUM_SPEEDS; s++) begin
      $display("MEASURED pfc phases at %0d Gb/s: %0d of %0d accumulator phases started a pause",
               SPEEDS[s] / 1000, seen[s].num(), phases[s]);
      if (seen[s].num() != phases[s]) fail("not every accumulator phase was reached");
    end
    $display("MEASURED pfc expiry over %0d frames at every phase: late by %.3f to %.3f cycles",
             frames, worst_early, worst_late);
    step(600);
  endtask

  // Directed: zero quanta resumes at once, a new frame reloads a running
  // timer, a disabled priority is left alone, and PAUSE_EN ends a pause
  task automatic directed_frames();
    int q[NUM_CLASSES];
    longint n;
    win_rsp_t rsp;
    write_port(8, 25000, '1);

    send_one(8, 0, 1000);
    step(50);
    send_one(8, 0, 0);
    step();
    if (!pause[8][0]) fail("paused state cleared before the resume frame took effect");
    step();
    if (pause[8][0]) fail("zero quanta did not resume at once");

    send_one(8, 1, 10);
    step(40);
    measure_pause(8, 1, 20, n);
    if (n != exact_ceiling(20, 25000)) fail($sformatf("reloaded pause lasted %0d cycles", n));

    send_one(8, 2, 5000);
    step(20);
    q = '{default: 0};
    send_frame(8, 8'b1111_1011, q);
    step(3);
    if (!pause[8][2]) fail("a frame without the priority's enable bit resumed it");

    write_port(8, 25000, 8'b1111_1011);
    if (pause[8][2]) fail("clearing PAUSE_EN left the pause on");
    send_one(8, 2, 100);
    step(3);
    if (pause[8][2]) fail("a frame paused a priority whose PAUSE_EN is clear");
    write_port(8, 25000, '1);

    // Speed limits: the top speed is taken, one above it is refused
    write_port(9, SPEED_MAX, '1);
    check_read(9);
    measure_pause(9, 4, 1000, n);
    if (n != exact_ceiling(1000, SPEED_MAX)) fail($sformatf("pause at the top speed lasted %0d cycles", n));
    win_access(1, 9, {8'hFF, 6'b0, 18'(SPEED_MAX + 1)}, rsp);
    if (!rsp.error) fail("a speed above the top was taken");
    check_read(9);
  endtask

  // Random frames, speed and enable writes, counts and thresholds
  task automatic random_traffic(int unsigned cycles);
    for (int unsigned k = 0; k < cycles; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if ($urandom_range(0, 99) < 3) begin
          int q[NUM_CLASSES];
          for (int c = 0; c < NUM_CLASSES; c++) begin
            int r = $urandom_range(0, 9);
            q[c] = r < 3 ? 0 : r < 8 ? $urandom_range(1, 40) : $urandom_range(41, 65535);
          end
          send_frame(p, NUM_CLASSES'($urandom()), q);
        end
      end
      if ($urandom_range(0, 99) < 2) begin
        int p = $urandom_range(0, NUM_PORTS - 1);
        int r = $urandom_range(0, 9);
        int speed = r < 6 ? SPEEDS[$urandom_range(0, NUM_SPEEDS - 1)] :
            r < 9 ? $urandom_range(0, SPEED_MAX) : $urandom_range(SPEED_MAX + 1, 262143);
        logic [NUM_CLASSES-1:0] enable = $urandom_range(0, 3) == 0 ? NUM_CLASSES'($urandom()) : '1;
        win_rsp_t rsp;
        win_access(1, p, {enable, 6'b0, 18'(speed)}, rsp);
        if (rsp.error != (speed > SPEED_MAX)) fail($sformatf("speed %0d answered error %b", speed, rsp.error));
        check_read(p);
      end
      if ($urandom_range(0, 99) < 20) begin
        int p = $urandom_range(0, NUM_PORTS - 1);
        int c = $urandom_range(0, NUM_CLASSES - 1);
        pg_occ[p][c].shared = cell_cnt_t'($urandom_range(0, 130));
        pg_occ[p][c].headroom = $urandom_range(0, 3) == 0 ? cell_cnt_t'($urandom_range(1, 40)) : '0;
        pg_desc[p][c] = $urandom_range(0, 4) == 0 ? cell_cnt_t'($urandom_range(0, 130)) : '0;
      end
      if ($urandom_range(0, 999) < 5) begin
        int c = $urandom_range(0, NUM_CLASSES - 1);
        cfg.prio[c].lossless = $urandom_range(0, 3) != 0;
        cfg.prio[c].xoff = cell_cnt_t'($urandom_range(60, 120));
        cfg.prio[c].xon = $urandom_range(0, 9) == 0 ? cell_cnt_t'($urandom_range(60, 130)) :
            cell_cnt_t'($urandom_range(10, 60));
      end
      step();
    end
  endtask

  // Directed XOFF hysteresis on a few pairs: rise at XOFF by shared cells,
  // descriptors or headroom, hold between the thresholds, fall at XON exactly
  task automatic xoff_expect(int p, int c, bit value, string what);
    step(2);
    if (xoff[p][c] !== value)
      fail($sformatf("xoff of port %0d priority %0d is %b after %s", p, c, xoff[p][c], what));
  endtask

  task automatic directed_xoff();
    int pairs[3][2] = '{'{0, 3}, '{7, 0}, '{15, 7}};
    foreach (pairs[k]) begin
      int p = pairs[k][0];
      int c = pairs[k][1];
      cfg.prio[c].lossless = 1'b1;
      cfg.prio[c].xoff = cell_cnt_t'(100);
      cfg.prio[c].xon = cell_cnt_t'(40);
      pg_occ[p][c] = '0;
      pg_desc[p][c] = '0;
      xoff_expect(p, c, 0, "no cells");

      pg_occ[p][c].shared = cell_cnt_t'(99);
      xoff_expect(p, c, 0, "shared one below XOFF");
      pg_occ[p][c].shared = cell_cnt_t'(100);
      xoff_expect(p, c, 1, "shared at XOFF");
      pg_occ[p][c].shared = cell_cnt_t'(70);
      xoff_expect(p, c, 1, "shared between the thresholds");
      pg_occ[p][c].shared = cell_cnt_t'(41);
      xoff_expect(p, c, 1, "shared one above XON");
      pg_occ[p][c].shared = cell_cnt_t'(40);
      xoff_expect(p, c, 0, "shared at XON");
      pg_occ[p][c].shared = cell_cnt_t'(70);
      xoff_expect(p, c, 0, "shared back between the thresholds");

      pg_desc[p][c] = cell_cnt_t'(100);
      xoff_expect(p, c, 1, "descriptors at XOFF");
      pg_desc[p][c] = cell_cnt_t'(40);
      xoff_expect(p, c, 1, "descriptors at XON with shared above it");
      pg_occ[p][c].shared = cell_cnt_t'(40);
      xoff_expect(p, c, 0, "both at XON");

      pg_occ[p][c].headroom = cell_cnt_t'(1);
      pg_occ[p][c].shared = '0;
      xoff_expect(p, c, 1, "one headroom cell");
      pg_occ[p][c].headroom = '0;
      xoff_expect(p, c, 0, "headroom empty");

      pg_occ[p][c].shared = cell_cnt_t'(120);
      xoff_expect(p, c, 1, "shared above XOFF");
      cfg.prio[c].lossless = 1'b0;
      xoff_expect(p, c, 0, "a lossy priority");
      pg_occ[p][c] = '0;
      pg_desc[p][c] = '0;
      step();
    end
  endtask

  // Reset in the middle of pauses, with a frame and a window access in the
  // first cycle after it
  task automatic reset_mid_pause();
    win_rsp_t rsp;
    for (int p = 0; p < NUM_PORTS; p++) send_one(p, p % NUM_CLASSES, 30000);
    step(10);
    if (pause == '0) fail("no pause before the reset");
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    send_one(0, 5, 2);
    win_valid = 1'b1;
    win_req = '{write: 1'b0, addr: 16'h0140, wdata: '0};
    step();
    while (!win_ready) step();
    if (win_rsp.rdata !== 32'hFF01_86A0 || win_rsp.error) fail("window after reset did not read the reset value");
    step();
    if (!pause[0][5]) fail("frame in the first cycle after reset was not taken");
    for (int p = 1; p < NUM_PORTS; p++) if (pause[p] != '0) fail("reset left a pause on");
    step(20);
  endtask

  initial begin
    if (!$value$plusargs("cycles=%d", cycles_random)) cycles_random = 200000;
    if (!$value$plusargs("sweep=%d", sweep_frames)) sweep_frames = 200000;
    cfg = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg.prio[c].xoff = cell_cnt_t'(NUM_CELLS_DEFAULT);
      cfg.prio[c].xon = cell_cnt_t'(NUM_CELLS_DEFAULT);
    end
    pg_occ = '0;
    pg_desc = '0;
    rx_enable = '0;
    rx_quanta = '0;
    win_req = '0;
    idle_inputs();
    step(4);
    rst_n = 1'b1;
    step(2);

    for (int p = 0; p < NUM_PORTS; p++) check_read(p);
    // XOFF only, without the pause timers' long phase sweep
    if ($test$plusargs("xoff_only")) begin
      directed_xoff();
      random_traffic(cycles_random);
    end else begin
      directed_expiry();
      // A short run leaves out the sweep of every accumulator phase
      if (!$test$plusargs("no_sweep")) phase_sweep();
      directed_frames();
      random_traffic(cycles_random);
      reset_mid_pause();
      random_traffic(cycles_random / 4);
    end

    $display("checked pause in %0d cycles and xoff in %0d cycles", pause_checks, xoff_checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 10_000_000;
    wait (cycle >= limit);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
