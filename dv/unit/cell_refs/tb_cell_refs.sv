// Reference count pipeline testbench with its own model of copies left
module tb_cell_refs
  import gtm_pkg::*;
#(
    parameter int NUM_CELLS = 256
);

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int MAX_ERRORS = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic        issue_valid;
  copy_issue_t issue;
  logic        issue_ready;
  logic        egr_done_valid;
  copy_done_t  egr_done;
  logic        flush_done_valid;
  copy_done_t  flush_done;
  logic        flush_done_ready;
  logic        rel_valid;
  rel_t        rel;
  logic        rel_ready;
  logic        chain_valid;
  chain_t      chain;
  logic        chain_ready;
  logic        hurry;

  gtm_cell_refs #(
      .NUM_CELLS(NUM_CELLS)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_init_done       (1'b1),
      .i_issue_valid     (issue_valid),
      .i_issue           (issue),
      .o_issue_ready     (issue_ready),
      .i_egr_done_valid  (egr_done_valid),
      .i_egr_done        (egr_done),
      .i_flush_done_valid(flush_done_valid),
      .i_flush_done      (flush_done),
      .o_flush_done_ready(flush_done_ready),
      .o_rel_valid       (rel_valid),
      .o_rel             (rel),
      .i_rel_ready       (rel_ready),
      .o_chain_valid     (chain_valid),
      .o_chain           (chain),
      .i_chain_ready     (chain_ready),
      .o_hurry           (hurry)
  );

  // Model: packets by first cell
  typedef struct {
    bit         live;
    bit         issued;
    int         copies;
    int         pending;
    int         done;
    port_t      iport;
    prio_t      prio;
    logic       headroom;
    pkt_cells_t cells;
    qid_t       copy_qid[NUM_PORTS];
  } packet_t;

  packet_t packets[NUM_CELLS];
  int free_cells[$];
  copy_done_t retire_expected[$];
  copy_done_t released[$];
  longint releases_ahead;
  longint issues_beside_egress;

  longint cycle;
  int errors;
  int issue_percent;
  int egr_percent;
  int flush_percent;
  int ready_percent;
  bit traffic_on;
  bit flush_taken;
  bit issue_taken;
  longint retired;
  longint issued_packets;
  longint same_cycle_last;
  longint same_cycle_pairs;
  int max_backlog;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // A copy that can complete: issued and not yet handed out
  function automatic int pick_packet(int avoid);
    int candidates[$];
    for (int index = 0; index < NUM_CELLS; index++) begin
      if (packets[index].live && packets[index].issued && packets[index].pending > 0
          && index != avoid) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size() - 1)];
  endfunction

  function automatic copy_done_t take_copy(int index);
    copy_done_t copy;
    int slot = packets[index].copies - packets[index].pending;
    packets[index].pending--;
    copy.qid = packets[index].copy_qid[slot];
    copy.iport = packets[index].iport;
    copy.prio = packets[index].prio;
    copy.headroom = packets[index].headroom;
    copy.cells = packets[index].cells;
    copy.first_cell = cell_t'(index);
    return copy;
  endfunction

  // A copy counted by the pipeline; the last one retires the packet
  function automatic void count_copy(copy_done_t copy);
    int index = int'(copy.first_cell);
    packets[index].done++;
    if (packets[index].done == packets[index].copies) retire_expected.push_back(copy);
  endfunction

  task automatic drive();
    int egr_index;
    int flush_index;

    if (issue_taken) issue_valid = 1'b0;
    if (flush_taken) flush_done_valid = 1'b0;
    issue_taken = 1'b0;
    flush_taken = 1'b0;

    // New packet, held until taken
    if (!issue_valid && traffic_on && free_cells.size() > 0 && $urandom_range(0, 99) < issue_percent)
    begin
      int index;
      free_cells.shuffle();
      index = free_cells.pop_front();
      packets[index].live = 1'b1;
      packets[index].issued = 1'b0;
      packets[index].copies = $urandom_range(0, 3) == 0 ? 1 : $urandom_range(1, NUM_PORTS);
      packets[index].pending = packets[index].copies;
      packets[index].done = 0;
      packets[index].iport = port_t'($urandom);
      packets[index].prio = prio_t'($urandom);
      packets[index].headroom = 1'($urandom);
      packets[index].cells = pkt_cells_t'($urandom_range(1, MTU_CELLS));
      foreach (packets[index].copy_qid[slot]) packets[index].copy_qid[slot] = qid_t'($urandom);
      issue_valid = 1'b1;
      issue.first_cell = cell_t'(index);
      issue.copies = copies_t'(packets[index].copies);
    end

    // Egress completion, never stalled. Its stall is modelled by holding the
    // egress back while the pipeline asks for engine slots.
    egr_done_valid = 1'b0;
    egr_index = -1;
    if ((!hurry || $urandom_range(0, 9) == 0) && $urandom_range(0, 99) < egr_percent) begin
      egr_index = pick_packet(-1);
    end
    if (egr_index >= 0) begin
      egr_done_valid = 1'b1;
      egr_done = take_copy(egr_index);
    end else begin
      egr_done = copy_done_t'({$urandom, $urandom});
    end

    // Flush completion, held until taken. Half of the time it takes a copy
    // of the packet the egress finishes now, often its last two copies.
    if (!flush_done_valid && $urandom_range(0, 99) < flush_percent) begin
      flush_index = -1;
      if (egr_index >= 0 && packets[egr_index].pending > 0 && $urandom_range(0, 1) == 0) begin
        flush_index = egr_index;
      end else begin
        flush_index = pick_packet(-1);
      end
      if (flush_index >= 0) begin
        flush_done_valid = 1'b1;
        flush_done = take_copy(flush_index);
      end
    end

    rel_ready = $urandom_range(0, 99) < ready_percent;
    chain_ready = $urandom_range(0, 99) < ready_percent;
  endtask

  // Handshakes of the cycle, in the order the pipeline counts them
  task automatic record();
    if (issue_valid && issue_ready) begin
      packets[int'(issue.first_cell)].issued = 1'b1;
      issued_packets++;
      issue_taken = 1'b1;
      if (egr_done_valid) issues_beside_egress++;
    end
    // The last two copies of a packet offered in one cycle, one from each side
    if (egr_done_valid && flush_done_valid && egr_done.first_cell == flush_done.first_cell) begin
      int index = int'(flush_done.first_cell);
      same_cycle_pairs++;
      if (packets[index].done + 2 == packets[index].copies) same_cycle_last++;
    end
    if (egr_done_valid) count_copy(egr_done);
    if (flush_done_valid && flush_done_ready) begin
      count_copy(flush_done);
      flush_taken = 1'b1;
    end
  endtask

  // Retired packets: the shared release of the last copy, then the chain.
  // Releases can run ahead of the chains, in the same order.
  task automatic check_outputs();
    int backlog;
    backlog = retire_expected.size() + released.size();
    if (backlog > max_backlog) max_backlog = backlog;

    if (chain_valid && released.size() == 0) fail("chain before its release");
    if (chain_valid && chain_ready && released.size() != 0) begin
      copy_done_t copy;
      int index;
      copy = released.pop_front();
      index = int'(copy.first_cell);
      if (chain.first_cell !== copy.first_cell || chain.cells !== copy.cells) begin
        fail($sformatf("chain %p, expected from %p", chain, copy));
      end
      if (packets[index].done != packets[index].copies) fail("chain before the last copy");
      packets[index].live = 1'b0;
      free_cells.push_back(index);
      retired++;
    end
    if (rel_valid && rel_ready) begin
      if (retire_expected.size() == 0) begin
        fail("release of a packet that is not retired");
      end else begin
        copy_done_t copy;
        copy = retire_expected.pop_front();
        if (rel.qid !== copy.qid || rel.iport !== copy.iport || rel.prio !== copy.prio
            || rel.cells !== copy.cells || rel.headroom !== copy.headroom
            || rel.rel_queue !== 1'b0 || rel.rel_shared !== 1'b1) begin
          fail($sformatf("release %p, expected from %p", rel, copy));
        end
        released.push_back(copy);
        if (released.size() > 1) releases_ahead++;
      end
    end
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles, %0d cells free, %0d retired waiting",
               cycle, free_cells.size(), retire_expected.size());
      $finish;
    end
    drive();
    #1;
    record();
    check_outputs();
  endtask

  task automatic drain();
    traffic_on = 1'b0;
    egr_percent = 50;
    flush_percent = 30;
    ready_percent = 70;
    while (free_cells.size() != NUM_CELLS || issue_valid || flush_done_valid) step();
    repeat (8) step();
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    cycle = 0;
    errors = 0;
    issue_valid = 1'b0;
    issue = '0;
    egr_done_valid = 1'b0;
    egr_done = '0;
    flush_done_valid = 1'b0;
    flush_done = '0;
    rel_ready = 1'b0;
    chain_ready = 1'b0;
    issue_taken = 1'b0;
    flush_taken = 1'b0;
    released.delete();
    releases_ahead = 0;
    issues_beside_egress = 0;
    for (int index = 0; index < NUM_CELLS; index++) begin
      packets[index].live = 1'b0;
      free_cells.push_back(index);
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int phase = 0; phase < 12; phase++) begin
      issue_percent = $urandom_range(20, 100);
      egr_percent = phase % 3 == 0 ? 100 : $urandom_range(20, 90);
      flush_percent = phase % 4 == 1 ? 0 : $urandom_range(10, 80);
      ready_percent = phase % 3 == 2 ? $urandom_range(5, 30) : $urandom_range(50, 100);
      traffic_on = 1'b1;
      repeat (5000) step();
      if (phase % 4 == 3) drain();
    end
    drain();

    $display("MEASURED cell_refs: %0d packets issued, %0d retired", issued_packets, retired);
    $display("MEASURED cell_refs: %0d egress and flush completions of one packet in one cycle, %0d of them its last two copies",
             same_cycle_pairs, same_cycle_last);
    $display("MEASURED cell_refs: at most %0d retired packets waiting, %0d releases ahead of an earlier chain, %0d issues taken beside an egress copy",
             max_backlog, releases_ahead, issues_beside_egress);

    if (retired != issued_packets) fail("packets not retired");
    if (retire_expected.size() != 0 || released.size() != 0) fail("retired packets left over");
    if (releases_ahead == 0 || issues_beside_egress == 0) fail("a case was never reached");
    if (same_cycle_last == 0) fail("the last two copies never finished in one cycle");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
