// A shaped queue alone in its weighted class, beside a backlogged class

// Bytes of a stream's first beats from one cycle up to another
function automatic longint share_bytes(int index, longint from_cycle, longint to_cycle);
  longint bytes = 0;
  for (int k = 0; k < stream_count[index]; k++)
    if (stream_cycles[index][k] >= from_cycle && stream_cycles[index][k] < to_cycle)
      bytes += stream_charges[index][k] - CHARGE_OVERHEAD;
  return bytes;
endfunction

// Queue 34 alone in weighted class 1 and queue 35 alone in weighted class 2
// of port 5, both class quanta 9,216 bytes, the port ready in 40 % of
// cycles. Queue 34 is shaped to 200 Gb/s with a burst of 200,000 bytes, far
// above what the port gives it, so its bucket should never close and the
// classes should share the port as if it were unshaped. +unshaped leaves
// the bucket unshaped for reference.
task automatic test_shape_class_share();
  localparam int PORT = 5;
  localparam int QUANTUM = 9216;
  localparam int LONGEST = 1518;
  localparam int EARLY_WINDOW = 3000;
  int queues[2] = '{34, 35};
  int classes[2] = '{1, 2};
  int length_max[2] = '{LONGEST, 64};
  int backlog[2] = '{20, 40};
  longint offered[2];
  longint code = 986895059;
  int burst = 200000;
  int window = 40000;
  int duty = 400;
  bit shaped = !$test$plusargs("unshaped");
  int slot;
  int drops;
  longint start;
  longint bytes[2];
  longint early_bytes[2];
  real shares[2];
  real early_shares[2];
  longint gap;
  longint bound;
  string first_off;

  void'($value$plusargs("window=%d", window));

  // Port, classes, queues and the bucket of queue 34
  stop_traffic = 1'b0;
  enable_ports(NUM_PORTS'(1) << PORT);
  foreach (classes[index]) reg_write(reg_node_cfg(PORT, classes[index]), QUANTUM);
  foreach (queues[index]) create_queue(queues[index], PORT, classes[index], QUANTUM);
  set_shaper(SHAPER_QUEUE, queues[0], 0, 0, code, burst, shaped);
  cmd_collect(0);

  // Twenty packets each behind a stalled port
  phase = "queues filled behind a stalled port";
  set_ready(PORT, READY_NEVER);
  foreach (queues[index]) record_queue_stream(index, queues[index]);
  for (int count = 0; count < 20; count++)
    foreach (queues[index]) begin
      offer(make_packet(queues[index], index, classes[index], random_range(RNG_TEST, 64, length_max[index]),
                        FAULT_NONE));
      offered[index]++;
    end
  wait_ingress_idle();
  wait_cycles(50);
  drops = gm_drop_count();

  if (shaped) begin
    gm_shape_meter(queues[0], code, burst, CHARGE_OVERHEAD, 1 << 20);
    slot = watch_add(queues[0], code, burst, 1'b0, 4);
  end

  // Each queue is topped up while it holds fewer than its backlog plus what
  // may be pending at the port or still in the ingress, so that it never
  // drops below its backlog
  phase = shaped ? "shaped queue alone in its weighted class" : "unshaped queue alone in its weighted class";
  set_ready(PORT, READY_DUTY, duty);
  start = cycle;
  fork
    while (!stop_traffic) begin
      bit sent = 1'b0;
      foreach (queues[index])
        if (offered[index] - stream_count[index] < backlog[index] + PENDING_LIMIT + 6) begin
          offer(make_packet(queues[index], index, classes[index], random_range(RNG_TEST, 64, length_max[index]),
                            FAULT_NONE));
          offered[index]++;
          sent = 1'b1;
        end
      if (!sent) @(posedge clk);
    end
  join_none
  wait_cycles(window);
  stop_traffic = 1'b1;
  wait fork;

  foreach (queues[index]) begin
    bytes[index] = share_bytes(index, start, start + window);
    early_bytes[index] = share_bytes(index, start, start + EARLY_WINDOW);
    shares[index] = real'(bytes[index]) / QUANTUM;
    early_shares[index] = real'(early_bytes[index]) / QUANTUM;
    stop_stream(index);
  end
  drops = gm_drop_count() - drops;

  // Queues and scheduling: over n complete visits each backlogged member is
  // served n quanta to within one quantum plus one MTU, and weighted classes
  // gain their quanta together. The shares are counted at first beats, which
  // at either end of the window can leave out the packets pending at the
  // port, up to eight of the longest packet.
  gap = bytes[0] > bytes[1] ? bytes[0] - bytes[1] : bytes[1] - bytes[0];
  bound = QUANTUM + MTU_BYTES + 2 * PENDING_LIMIT * LONGEST;
  measured($sformatf("queue %0d %0s in class 1 and queue %0d in class 2 of port %0d, class quanta %0d, ready in %0d per mille of cycles, %0d cycles: classes 1 and 2 sent %.2f and %.2f class quanta (%.2f and %.2f after %0d cycles), %0d bytes apart against a bound of %0d (%.2f quanta), %0d drops",
                     queues[0], shaped ? $sformatf("shaped to %.3f Gb/s with a burst of %0d bytes",
                                                   gm_shape_rate_bps(code) / 1.0e9, burst) : "unshaped",
                     queues[1], PORT, QUANTUM, duty, window, shares[0], shares[1], early_shares[0], early_shares[1],
                     EARLY_WINDOW, gap, bound, real'(bound) / QUANTUM, drops));
  if (shaped) begin
    report_shared(slot, "alone in class 1", first_off);
    gm_shape_untrack(queues[0]);
  end
  watch_stop();
  set_ready(PORT, READY_ALWAYS);
  set_shaper(SHAPER_QUEUE, queues[0], 0, 0, 0, 0, 1'b0);
  cmd_collect(0);

  if (drops != 0) fail($sformatf("%0d packets were dropped, so the classes may not have stayed backlogged", drops));
  if (shaped && first_off != "") fail(first_off);
  if (gap > bound)
    fail($sformatf("classes 1 and 2 of port %0d sent %.2f and %.2f class quanta over %0d cycles, %0d bytes apart, more than one class quantum plus one MTU plus the packets pending at the port (%0d bytes)",
                   PORT, shares[0], shares[1], window, gap, bound));
endtask
