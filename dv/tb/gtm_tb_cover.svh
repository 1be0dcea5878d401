// Cover points of the corner cases named by the requirements and the design review

localparam int COVER_NEVER = -1;
localparam int COVER_SLOW_RATE = 4934;
localparam int COVER_JUMBO_BYTES = 9000;
localparam int COVER_QUANTUM_RATIO = 8;

// A move pushed in the cycles around the first beat of a packet to its queue
covergroup cg_move_enqueue with function sample (int offset);
  cp_offset: coverpoint offset {
    bins first_beat_earlier = {[-4 : -1]};
    bins first_beat_together = {0};
    bins first_beat_later = {[1 : 4]};
  }
endgroup

// A jumbo packet of a queue whose quantum is at most an eighth of it
covergroup cg_jumbo_quantum with function sample (bit far_above);
  cp_far_above: coverpoint far_above {bins hit = {1};}
endgroup

// A departure charged to a bucket of at most 1 Mb/s after an idle time
// longer than a quarter of the counter's range that crossed its wrap
covergroup cg_slow_bucket_wrap with function sample (bit wrapped);
  cp_wrapped: coverpoint wrapped {bins hit = {1};}
endgroup

// A zero-quanta frame for a paused class while a packet of that class is
// half sent on its port
covergroup cg_resume_mid_packet with function sample (bit mid_packet);
  cp_mid_packet: coverpoint mid_packet {bins hit = {1};}
endgroup

// A multicast copy after the first of its packet dropped for lack of cells or
// descriptors
covergroup cg_mcast_exhaustion with function sample (bit exhausted);
  cp_exhausted: coverpoint exhausted {bins hit = {1};}
endgroup

// A pause frame in each of the 16 cycles from a first beat of its class on its
// port
covergroup cg_pause_start with function sample (int offset);
  cp_offset: coverpoint offset {bins cycle[] = {[0 : 15]};}
endgroup

// A flush that reaches a queue while it waits in the timing wheel
covergroup cg_flush_in_wheel with function sample (bit in_wheel);
  cp_in_wheel: coverpoint in_wheel {bins hit = {1};}
endgroup

cg_move_enqueue cover_move_enqueue = new;
cg_jumbo_quantum cover_jumbo_quantum = new;
cg_slow_bucket_wrap cover_slow_bucket_wrap = new;
cg_resume_mid_packet cover_resume_mid_packet = new;
cg_mcast_exhaustion cover_mcast_exhaustion = new;
cg_pause_start cover_pause_start = new;
cg_flush_in_wheel cover_flush_in_wheel = new;

// What the points are sampled from
longint cover_move_cycle[MAX_QUEUES];
longint cover_arrival_cycle[MAX_QUEUES];
int cover_quantum[MAX_QUEUES];
int cover_queue_rate[MAX_QUEUES];
int cover_class_rate[NUM_PORTS][NUM_CLASSES];
int cover_port_rate[NUM_PORTS];
longint cover_queue_departure[MAX_QUEUES];
longint cover_class_departure[NUM_PORTS][NUM_CLASSES];
longint cover_port_departure[NUM_PORTS];
longint cover_start_cycle[NUM_PORTS][NUM_CLASSES];
bit cover_pause_frame[NUM_PORTS][NUM_CLASSES];

initial begin
  foreach (cover_move_cycle[qid]) begin
    cover_move_cycle[qid] = COVER_NEVER;
    cover_arrival_cycle[qid] = COVER_NEVER;
    cover_quantum[qid] = 0;
    cover_queue_rate[qid] = 0;
    cover_queue_departure[qid] = COVER_NEVER;
  end
  foreach (cover_port_rate[port]) begin
    cover_port_rate[port] = 0;
    cover_port_departure[port] = COVER_NEVER;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      cover_class_rate[port][cls] = 0;
      cover_class_departure[port][cls] = COVER_NEVER;
      cover_start_cycle[port][cls] = COVER_NEVER;
      cover_pause_frame[port][cls] = 1'b0;
    end
  end
end

function automatic bit cover_queue_known(int qid);
  return qid >= 0 && qid < MAX_QUEUES;
endfunction

// Commands as they are pushed: moves and quanta
function automatic void cover_command(int opcode, int arg0, int arg1);
  int qid = arg0 & 'hFFFF;
  if (!cover_queue_known(qid)) return;
  if (opcode == OP_MOVE) begin
    cover_move_cycle[qid] = cycle;
    if (cover_arrival_cycle[qid] != COVER_NEVER && cycle - cover_arrival_cycle[qid] <= 4)
      cover_move_enqueue.sample(int'(cover_arrival_cycle[qid] - cycle));
  end else if (opcode == OP_CREATE || opcode == OP_MODIFY) begin
    cover_quantum[qid] = arg1 & 'hFFFF;
  end
endfunction

// Bucket rates as they are set
function automatic void cover_shaper(int target, int qid, int port, int cls, longint rate, bit shaped);
  int value = shaped ? int'(rate) : 0;
  if (target == SHAPER_QUEUE && cover_queue_known(qid)) cover_queue_rate[qid] = value;
  else if (target == SHAPER_PORT && port < NUM_PORTS) cover_port_rate[port] = value;
  else if (port < NUM_PORTS && cls < NUM_CLASSES) cover_class_rate[port][cls] = value;
endfunction

// First beat of a packet taken on the ingress
function automatic void cover_arrival(int qid);
  if (!cover_queue_known(qid)) return;
  cover_arrival_cycle[qid] = cycle;
  if (cover_move_cycle[qid] != COVER_NEVER && cycle - cover_move_cycle[qid] <= 4)
    cover_move_enqueue.sample(int'(cycle - cover_move_cycle[qid]));
endfunction

// A slow bucket idle for longer than a quarter of the counter's range, across
// the wrap of the counter, which counts from the end of reset
function automatic bit cover_slow_wrap(int rate, longint last);
  longint start;
  if (rate <= 0 || rate > COVER_SLOW_RATE || last == COVER_NEVER) return 1'b0;
  start = reset_end_cycle < 0 ? 0 : reset_end_cycle;
  return cycle - last > (longint'(1) << (TIME_W - 2))
      && (cycle - start) >> TIME_W != (last - start) >> TIME_W;
endfunction

// First beat of a packet on the egress
function automatic void cover_departure(int port, int qid);
  int cls;
  bit wrapped;
  if (!cover_queue_known(qid) || queue_class[qid] < 0) return;
  cls = queue_class[qid];
  cover_start_cycle[port][cls] = cycle;
  wrapped = cover_slow_wrap(cover_queue_rate[qid], cover_queue_departure[qid])
      || cover_slow_wrap(cover_class_rate[port][cls], cover_class_departure[port][cls])
      || cover_slow_wrap(cover_port_rate[port], cover_port_departure[port]);
  cover_slow_bucket_wrap.sample(wrapped);
  cover_queue_departure[qid] = cycle;
  cover_class_departure[port][cls] = cycle;
  cover_port_departure[port] = cycle;
endfunction

// Last beat of a packet on the egress
function automatic void cover_packet_end(int qid, int length);
  if (!cover_queue_known(qid) || cover_quantum[qid] <= 0) return;
  cover_jumbo_quantum.sample(length >= COVER_JUMBO_BYTES
                             && length >= COVER_QUANTUM_RATIO * cover_quantum[qid]);
endfunction

// A received PFC frame for one class, before the model takes it
function automatic void cover_pfc_frame(int port, int prio, int quanta);
  if (quanta == 0) begin
    cover_resume_mid_packet.sample(gm_pfc_paused(cycle, port, prio) != 0 && rx[port].active
                                   && cover_queue_known(rx[port].qid)
                                   && queue_class[rx[port].qid] == prio);
  end else begin
    cover_pause_frame[port][prio] = 1'b1;
  end
endfunction

// Pause frames of the cycle against the first beats, sampled after the first
// beats of the same cycle are recorded, so that a frame in the cycle of a first
// beat counts as offset 0 rather than against the packet before
function automatic void cover_pause_offsets();
  foreach (cover_pause_frame[port, prio]) begin
    if (cover_pause_frame[port][prio] && cover_start_cycle[port][prio] != COVER_NEVER)
      cover_pause_start.sample(int'(cycle - cover_start_cycle[port][prio]));
    cover_pause_frame[port][prio] = 1'b0;
  end
endfunction

// Admission decision of a packet or copy
function automatic void cover_admission(occ_adm_t event_record);
  cover_mcast_exhaustion.sample(event_record.req.mcast && !event_record.req.copy_first
                                && (event_record.verdict.code == ADM_DROP_BUFFER
                                    || event_record.verdict.code == ADM_DROP_DESC));
endfunction

// The scheduler's record of queues in the wheel is seen only inside the
// block, so this point reads it where a flush enters the queues. A netlist
// has no such names, so the gate-level run leaves it out.
`ifndef GTM_NETLIST
always @(posedge clk) begin
  if (rst_n && dut.enq_valid && dut.enq_ready && dut.enq.op == ENQ_FLUSH)
    cover_flush_in_wheel.sample(dut.u_sched.u_queue_sched.u_away.wheel_r[int'(dut.enq.qid)]);
end
`endif
