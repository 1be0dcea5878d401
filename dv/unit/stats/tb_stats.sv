// Statistics unit testbench: random events at up to one per cycle on each
// stream, flush drops with back-pressure, and counter reads through the window
module tb_stats
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 256
);

  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int WINDOW_LIMIT = 1000;
  localparam int EARLY_CYCLES = 64;
  localparam int NUM_COUNTERS = 4;
  localparam int MAX_ERRORS = 10;
  localparam int CARRY_EVENTS = 470000;
  localparam int BACKLOG_GAP = 40;
  localparam int BACKLOG_READS = 60;
  localparam int BACKLOG_WAIT = 10;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Unit under test
  logic      tx_valid;
  stats_tx_t tx;
  logic      adm_valid;
  occ_adm_t  adm;
  logic      adm_unset;
  logic      flush_valid;
  qid_t      flush_qid;
  logic      flush_ready;
  logic      adm_hold;
  logic      win_valid;
  win_req_t  win_req;
  logic      win_ready;
  win_rsp_t  win_rsp;
  logic      init_done;

  gtm_stats #(
      .NUM_QUEUES(NUM_QUEUES)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_tx_valid        (tx_valid),
      .i_tx              (tx),
      .i_adm_valid       (adm_valid),
      .i_adm             (adm),
      .i_adm_unset       (adm_unset),
      .i_flush_drop_valid(flush_valid),
      .i_flush_drop_qid  (flush_qid),
      .o_flush_drop_ready(flush_ready),
      .o_adm_hold        (adm_hold),
      .i_win_valid       (win_valid),
      .i_win_req         (win_req),
      .o_win_ready       (win_ready),
      .o_win_rsp         (win_rsp),
      .o_init_done       (init_done)
  );

  // Events of every counter as (cycle, running sum), and what reads took
  typedef struct {
    longint cycle;
    longint sum;
  } mark_t;

  mark_t history[NUM_QUEUES][NUM_COUNTERS][$];
  longint total[NUM_QUEUES][NUM_COUNTERS];
  longint taken[NUM_QUEUES][NUM_COUNTERS];
  longint base[NUM_QUEUES][NUM_COUNTERS];

  longint cycle;
  int errors;
  int reads;
  int clearing_reads;
  int back_to_back_reads;
  int max_wait;
  int flush_waits;
  int flush_wait_run;
  int flush_wait_max;
  int holds;
  bit held_at[longint];
  longint events;

  // Knobs
  int tx_percent;
  int adm_percent;
  int flush_percent;
  bit few_queues;
  bit traffic_on;
  bit carry_run;
  bit backlog_run;
  qid_t queue_set[3];

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void count(int queue, int counter, longint amount);
    mark_t entry;
    if (queue >= NUM_QUEUES || amount == 0) return;
    total[queue][counter] += amount;
    entry.cycle = cycle;
    entry.sum = total[queue][counter];
    if (!carry_run) history[queue][counter].push_back(entry);
    events++;
  endfunction

  // Running sum of the events seen before a cycle
  function automatic longint sum_before(int queue, int counter, longint limit);
    for (int index = history[queue][counter].size() - 1; index >= 0; index--) begin
      if (history[queue][counter][index].cycle < limit) return history[queue][counter][index].sum;
    end
    return base[queue][counter];
  endfunction

  function automatic qid_t pick_queue();
    int roll = $urandom_range(0, 99);
    if (roll < 3) return qid_t'($urandom_range(NUM_QUEUES, MAX_QUEUES - 1));
    if (few_queues) return queue_set[$urandom_range(0, 2)];
    return qid_t'($urandom_range(0, NUM_QUEUES - 1));
  endfunction

  // Stimulus of one cycle, counted when the edge takes it
  task automatic drive();
    if (flush_valid && flush_ready) flush_valid = 1'b0;
    tx_valid  = traffic_on && $urandom_range(0, 99) < tx_percent;
    adm_valid = traffic_on && $urandom_range(0, 99) < adm_percent;
    // Admission decides three cycles after the request that a hold kept out
    if (held_at.exists(cycle)) begin
      adm_valid = 1'b0;
      held_at.delete(cycle);
    end
    tx = '{qid: pick_queue(), length: len_t'($urandom_range(1, MTU_BYTES))};
    adm = occ_adm_t'({$urandom, $urandom});
    adm.req.qid = pick_queue();
    adm.verdict.code = adm_code_e'($urandom_range(0, 10));
    adm_unset = $urandom_range(0, 19) == 0;
    if (carry_run) begin
      tx = '{qid: queue_set[0], length: len_t'(MTU_BYTES)};
      adm_valid = 1'b0;
    end
    if (backlog_run) begin
      tx_valid = cycle % BACKLOG_GAP != 0;
      tx.qid = queue_set[$urandom_range(0, 2)];
      adm_valid = 1'b0;
    end
    if (!flush_valid && traffic_on && $urandom_range(0, 99) < flush_percent) begin
      flush_valid = 1'b1;
      flush_qid   = pick_queue();
    end
  endtask

  task automatic record();
    if (tx_valid) begin
      count(int'(tx.qid), 0, 1);
      count(int'(tx.qid), 1, longint'(tx.length));
    end
    if (adm_valid && !adm_unset && !(adm.verdict.code inside {ADM_ADMIT, ADM_MARK})) count(int'(adm.req.qid), 2, 1);
    if (adm_valid && !adm_unset && adm.verdict.code == ADM_MARK) count(int'(adm.req.qid), 3, 1);
    if (flush_valid && flush_ready) count(int'(flush_qid), 2, 1);
    if (flush_valid && !flush_ready) flush_waits++;
    flush_wait_run = flush_valid && !flush_ready ? flush_wait_run + 1 : 0;
    if (flush_wait_run > flush_wait_max) flush_wait_max = flush_wait_run;
    if (adm_hold) begin
      holds++;
      held_at[cycle+3] = 1'b1;
    end
  endtask

  // One cycle: inputs change after the falling edge and are taken at the rising
  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
    drive();
    #1;
    record();
  endtask

  // Window access as the register block makes it
  task automatic access(input bit write, input logic [5:0] offset, input logic [31:0] data,
                        output win_rsp_t rsp, output longint start, output longint finish);
    int waited = 0;
    step();
    win_valid = 1'b1;
    win_req = '{write: write, addr: 16'h0C00 | 16'(offset), wdata: data};
    start = cycle;
    #1;
    while (!win_ready) begin
      step();
      win_valid = 1'b0;
      waited++;
      #1;
      if (waited > WINDOW_LIMIT) begin
        $display("TEST FAILED: window not answered in %0d cycles", WINDOW_LIMIT);
        $finish;
      end
    end
    rsp = win_rsp;
    finish = cycle;
    if (waited > max_wait) max_wait = waited;
    step();
    win_valid = 1'b0;
  endtask

  task automatic select(int queue, int counter, bit clear);
    win_rsp_t rsp;
    longint start;
    longint finish;
    logic [31:0] value;
    value = {7'b0, clear, 6'b0, 2'(counter), 16'(queue)};
    access(1'b1, 6'h00, value, rsp, start, finish);
    if (rsp.error) fail("select refused");
    access(1'b0, 6'h00, '0, rsp, start, finish);
    if (rsp.error || rsp.rdata !== value) fail($sformatf("select reads 0x%0h", rsp.rdata));
  endtask

  // Read the selected counter and check it against the events around the read
  task automatic read_counter(int queue, int counter, bit clear, output longint value);
    win_rsp_t rsp;
    longint start;
    longint finish;
    longint low_bound;
    longint high_bound;
    access(1'b0, 6'h04, '0, rsp, start, finish);
    value = longint'(rsp.rdata);
    if (rsp.error) fail("counter read refused");
    access(1'b0, 6'h08, '0, rsp, start, finish);
    value = value + (longint'(rsp.rdata) << 32);
    if (rsp.error) fail("upper word read refused");
    low_bound = sum_before(queue, counter, start - EARLY_CYCLES) - taken[queue][counter];
    high_bound = sum_before(queue, counter, finish + 1) - taken[queue][counter];
    if (carry_run) begin
      low_bound  = total[queue][counter] - taken[queue][counter];
      high_bound = low_bound;
    end
    if (value < low_bound || value > high_bound) begin
      fail($sformatf("queue %0d counter %0d reads %0d, expected %0d to %0d", queue, counter, value,
                     low_bound, high_bound));
    end
    if (clear) taken[queue][counter] += value;
    reads++;
    if (clear) clearing_reads++;
  endtask

  task automatic read_any();
    int queue;
    int counter;
    bit clear;
    longint value;
    queue = few_queues && $urandom_range(0, 3) != 0 ? int'(queue_set[$urandom_range(0, 2)]) :
        $urandom_range(0, NUM_QUEUES - 1);
    counter = $urandom_range(0, NUM_COUNTERS - 1);
    clear = $urandom_range(0, 99) < 80;
    select(queue, counter, clear);
    read_counter(queue, counter, clear, value);
    // The same counter again at once
    if ($urandom_range(0, 2) == 0) begin
      read_counter(queue, counter, clear, value);
      back_to_back_reads++;
    end
  endtask

  // Stop traffic and read every counter with clear: all that is left
  task automatic drain_and_check();
    longint value;
    traffic_on = 1'b0;
    while (flush_valid) step();
    repeat (EARLY_CYCLES + 10) step();
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        select(queue, counter, 1'b1);
        read_counter(queue, counter, 1'b1, value);
        if (taken[queue][counter] != total[queue][counter]) begin
          fail($sformatf("queue %0d counter %0d: reads took %0d of %0d events", queue, counter,
                         taken[queue][counter], total[queue][counter]));
        end
        history[queue][counter].delete();
        base[queue][counter] = total[queue][counter];
      end
    end
  endtask

  task automatic run_phase(int phase);
    few_queues = phase % 2 == 0;
    for (int index = 0; index < 3; index++) begin
      queue_set[index] = qid_t'($urandom_range(0, NUM_QUEUES - 1));
    end
    if (phase % 4 == 0) queue_set[1] = queue_set[0];
    tx_percent = phase % 3 == 0 ? 100 : $urandom_range(10, 90);
    adm_percent = phase % 3 == 1 ? 100 : $urandom_range(10, 90);
    flush_percent = $urandom_range(0, 60);
    traffic_on = 1'b1;
    repeat (40) begin
      repeat ($urandom_range(0, 30)) step();
      read_any();
    end
    drain_and_check();
  endtask

  // Transmit events in all but one cycle in BACKLOG_GAP and reads back to back.
  // Every read that takes a slot leaves one event more waiting, so the backlog
  // passes the read limit and later reads must wait for the quiet cycles.
  task automatic backlog_phase();
    int waits_before = max_wait;
    longint value;
    few_queues = 1'b1;
    for (int index = 0; index < 3; index++) begin
      queue_set[index] = qid_t'($urandom_range(0, NUM_QUEUES - 1));
    end
    tx_percent = 100;
    adm_percent = 0;
    flush_percent = 0;
    max_wait = 0;
    backlog_run = 1'b1;
    traffic_on = 1'b1;
    repeat (BACKLOG_READS) begin
      int queue = int'(queue_set[$urandom_range(0, 2)]);
      int counter = $urandom_range(0, 1);
      select(queue, counter, 1'b1);
      read_counter(queue, counter, 1'b1, value);
    end
    backlog_run = 1'b0;
    $display("MEASURED statistics longest read wait behind an event backlog: %0d cycles", max_wait);
    if (max_wait < BACKLOG_WAIT) fail("no read waited behind the event backlog");
    if (waits_before > max_wait) max_wait = waits_before;
    drain_and_check();
  endtask

  // Sequence
  initial begin
    int seed;
    win_rsp_t rsp;
    longint start;
    longint finish;
    longint value;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    cycle = 0;
    errors = 0;
    reads = 0;
    clearing_reads = 0;
    back_to_back_reads = 0;
    max_wait = 0;
    flush_waits = 0;
    flush_wait_run = 0;
    flush_wait_max = 0;
    holds = 0;
    events = 0;
    traffic_on = 1'b0;
    carry_run = 1'b0;
    backlog_run = 1'b0;
    few_queues = 1'b0;
    tx_valid = 1'b0;
    adm_valid = 1'b0;
    flush_valid = 1'b0;
    flush_qid = '0;
    tx = '0;
    adm = '0;
    adm_unset = 1'b0;
    win_valid = 1'b0;
    win_req = '0;
    foreach (total[queue, counter]) begin
      total[queue][counter] = 0;
      taken[queue][counter] = 0;
      base[queue][counter]  = 0;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Reads during the walk return zero at once
    select(3, 1, 1'b1);
    if (init_done) fail("walk ended too early to test reads during it");
    access(1'b0, 6'h04, '0, rsp, start, finish);
    if (rsp.error || rsp.rdata != 0 || finish != start) fail("read during the walk");
    while (!init_done) step();

    // Refused accesses
    access(1'b1, 6'h00, 32'(NUM_QUEUES), rsp, start, finish);
    if (!rsp.error) fail("select of a queue out of range taken");
    access(1'b1, 6'h00, 32'h0001_0000 | 32'h1000, rsp, start, finish);
    if (!rsp.error) fail("select with high queue bits taken");
    access(1'b1, 6'h04, '0, rsp, start, finish);
    if (!rsp.error) fail("write to the counter taken");
    access(1'b0, 6'h0C, '0, rsp, start, finish);
    if (!rsp.error) fail("unmapped word taken");
    access(1'b0, 6'h00, '0, rsp, start, finish);
    if (rsp.error || rsp.rdata !== 32'h0101_0003) begin
      fail($sformatf("select changed by a refused write: 0x%0h", rsp.rdata));
    end

    for (int phase = 0; phase < 12; phase++) run_phase(phase);
    backlog_phase();

    // Carry into the upper word: maximum-size packets on one queue
    carry_run = 1'b1;
    queue_set[0] = qid_t'($urandom_range(0, NUM_QUEUES - 1));
    traffic_on = 1'b1;
    tx_percent = 100;
    adm_percent = 0;
    flush_percent = 0;
    repeat (CARRY_EVENTS) step();
    traffic_on = 1'b0;
    repeat (EARLY_CYCLES) step();
    select(int'(queue_set[0]), 1, 1'b1);
    read_counter(int'(queue_set[0]), 1, 1'b1, value);
    if (value <= 64'hFFFF_FFFF) fail("byte count did not carry into the upper word");
    select(int'(queue_set[0]), 0, 1'b1);
    read_counter(int'(queue_set[0]), 0, 1'b1, value);
    select(int'(queue_set[0]), 1, 1'b0);
    read_counter(int'(queue_set[0]), 1, 1'b0, value);
    if (value != 0) fail("clear after the carry left a value");
    carry_run = 1'b0;

    $display("MEASURED statistics events: %0d, reads: %0d (%0d with clear, %0d repeated at once)",
             events, reads, clearing_reads, back_to_back_reads);
    $display("MEASURED statistics longest read wait: %0d cycles, flush drop waits: %0d",
             max_wait, flush_waits);
    $display("MEASURED statistics longest flush drop wait: %0d cycles (bound 6), %0d requests held back",
             flush_wait_max, holds);
    if (back_to_back_reads == 0 || flush_waits == 0 || holds == 0) fail("a case was never reached");
    if (flush_wait_max > 6) fail($sformatf("a flush drop waited %0d cycles", flush_wait_max));

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
