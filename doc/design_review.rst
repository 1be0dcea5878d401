Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it. Each row below is a fault that
they could show, with the fix now in the design and the test or run that
covers it. A covering test that does not exist yet is marked planned, and the
part it needs is named.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A queue holds one packet and is at its class head. The pop empties it
       while an enqueue lands in the same or the previous cycle without an
       activation, so the queue is never scheduled again.
     - high
     - The queue manager alone decides emptiness at pop commit, counting
       every enqueue up to that cycle. Only an enqueue that finds the queue
       empty with no pop outstanding activates it.
     - Queue manager unit test (enqueue at every cycle from peek to pop
       commit, with and without the pop), decision pipeline unit test, and
       the check that every queue with packets is scheduled in every
       top-level test (``top_members`` shows it passing a queue whose
       activations are on their way at two visits).
   * - R2
     - A one-queue class is emptied by a pop in the same cycle as an
       activation appends a second queue. The head update uses the stale link
       and the second queue is lost.
     - high
     - Link writes are forwarded into the head update, and an append to a
       class that empties in the same cycle becomes its head.
     - Scheduler unit test (activation in every cycle around the last pop).
       List integrity assertions, a walk of every class list in simulation,
       and a bounded proof of the class lists (``make formal``).
   * - R3
     - Activation, head update, tail write, pop count and sub-list refill all
       write queue RAMs in one cycle, beyond one write port, which halves
       64-byte throughput.
     - high
     - Every RAM has exactly one writer. Fields with two writers are split
       into one copy or counter per writer and combined where read.
     - Queue manager unit test (one enqueue and one dequeue per cycle).
       Top-level test ``b2b64`` (one packet in and one out per cycle).
   * - R4
     - A cold shaped queue holds its class for the whole refill multiply, so
       many low-rate shaped queues on one port cannot reach line rate.
     - high
     - Unshaped queues skip the bucket. A cold queue leaves the head in
       flight while its refill is computed and the class goes on (see R17).
     - Top-level test ``shape_many`` (512 queues shaped to 0.19 Gb/s in one
       class of a port shaped to 100 Gb/s, 64-byte packets, every queue's
       rate within 0.05 %, metered from a full bucket).
   * - R5
     - Refill, cap, charge and sign test of a hot bucket do not fit in the
       one-cycle head loop with the deficit update.
     - high
     - Only the 17-bit deficit sits in the head loop. The hot bucket takes
       two stages after it, and a pick whose earlier charge went negative is
       voided.
     - Unit test ``queue_shaper`` (hot charges of queues picked every second
       cycle, every update checked against the exact level, a closed bucket
       never seen open). Top-level test ``shape_hot`` (rounds of 40
       back-to-back packets from a full bucket at 10, 50 and 100 Gb/s, every
       departure checked against the bucket, and the last of a round against
       its ideal time). The head loop's timing is for ``make synth``.
   * - R6
     - A shaped queue that empties with a negative bucket is activated and
       served at once by its next packet, so sparse traffic beats its rate.
     - high
     - Such a queue waits in the timing wheel, and activations are absorbed
       while it is there.
     - Top-level tests ``shape_sparse`` and ``shape_sparse_time16`` (a
       1 Mb/s queue whose packets come while it is empty and its bucket
       closed, and a 1 Mb/s bucket after five wraps of a 16-bit counter,
       against the ideal times).
   * - R7
     - The bucket scrubber overwrites charges made to a hot bucket and a fast
       queue over-sends by 0.13 %.
     - high
     - Scrubs enter the charge pipeline as zero-length charges under the same
       bypass.
     - Class and port buckets: unit test ``shaper_narrow``, whose scrubs
       meet charges every few cycles. Queue buckets: a scrub only refreshes
       a queue with no operation in the last round, and the results are
       written in order. Unit test ``queue_shaper_narrow`` (a 16-bit counter
       wrapped during two quiet stretches, every bucket checked afterwards
       against its exact level). Top-level tests ``shape_rates`` (100 Gb/s
       over 850,000 cycles) and ``shape_rates_time16``, whose refreshes come
       every 16,384 cycles.
   * - R8
     - Class and port nodes sharing the timing wheel with queues need more
       than one insert and drain per cycle.
     - high
     - The wheel holds queue nodes only, with separate link memories per
       level and one per writer in level zero. Class and port buckets are
       flip-flops with their own eligibility registers.
     - Class and port buckets: unit tests ``shaper`` and ``shaper_narrow``.
       Wheel: unit tests ``wheel``, ``wheel_time16`` and ``wheel_reduced``
       (an insert, a migration and an expiry in 29,999 of 30,000 cycles,
       inserts into level zero beside migrations with no insert stall,
       bursts of one insert per cycle). Queues at full load: top-level test
       ``shape_load`` (1,024 queues shaped to 0.19 Gb/s over every port,
       under shaped classes and ports, about 290 M packets per second, every
       queue's rate within 0.05 %).
   * - R9
     - A packet committed just before a pause waits behind a slow port's
       beat buffer and starts long after the 12-cycle bound.
     - high
     - Cells are freed when their beat leaves. The beat arbiter never sends
       the first beat of a paused class and cancels that packet so it is
       fetched again.
     - Top-level test ``pfc_stop`` (pauses sent 0 to 59 cycles after a start
       of the class, so all around the next commit, on ports of 25, 50 and
       100 Gb/s, every first beat checked against the bound of 12 cycles).
   * - R10
     - Two paused lossless classes fill the port's pending entries and a
       lossy class on the same port starves.
     - high
     - Pending entries per class, and the port limit counts only unpaused
       classes.
     - Top-level tests ``pfc_lossy`` (a lossy class keeps its rate beside two
       paused lossless classes that filled their entries) and
       ``pfc_unstarted``.
   * - R11
     - Lossy multicast fan-out takes every descriptor, and a lossless packet
       far below XOFF is dropped.
     - high
     - Descriptors are counted like cells, and lossy copies cannot take the
       lossless reserve (``LLR``).
     - Admission unit test ``admission`` (lossy copies to 16 queues take
       the descriptors down to the reserve, then lossless traffic within its
       pool and headroom is admitted in full). Top-level tests
       ``mcast_exhaust`` (lossy multicast runs out of cells and descriptors
       while lossless copies and packets are never dropped) and
       ``mcast_reserve`` (lossy multicast to 16 ports leaves exactly the
       reserve, and lossless packets that fill their pool and the headroom
       of every ingress port use it to the last descriptor without a drop).
   * - R12
     - A queue is moved off a port that never gets picked, and the lazy
       migration never happens.
     - high
     - Classes with moved queues still linked get migration visits at least
       every 16 cycles.
     - ``sched`` (two of three backlogged queues of a class whose port is
       never picked are moved, and every packet leaves by its new node) and
       top-level tests ``move`` (a backlogged queue moved off a port whose
       ready stays low sends on its new port, and moves meet arriving
       packets at delays of 0 to 23 cycles) and ``move_edges`` (a queue
       moved off a paused class while its port carries another class, one
       moved there and back at once, and one moved off a class held shaped
       out by its excess rate).
   * - R13
     - The pause bound was counted from the commit instead of the first
       beat.
     - medium
     - The bound is stated at the first beat.
     - Top-level test ``pfc_stop``, which checks the bound at every first
       beat.
   * - R14
     - Eight pairs share a lossless pool that fills while each pair is below
       its XOFF point. No XOFF is sent, the headroom fills and a lossless
       packet is dropped.
     - high
     - XOFF also rises while a pair holds any headroom cells and falls only
       when its headroom is empty and its shared count is at or below XON.
     - Top-level tests ``pfc_lossless`` and ``pfc_lossless_slow`` (eight
       pairs congested at once with the pause answered after 20 and 400
       cycles, zero drops, every pair in headroom, XOFF checked exactly in
       every cycle).
   * - R15
     - With four pending entries per class and eight per port, two strict
       classes settle at four each and share the port equally.
     - high
     - Eight pending entries per class, so the port limit always binds
       first.
     - Top-level test ``strict`` (class 7 must send at least 80 % of the
       packets of a congested port; with four entries per class it gets
       half).
   * - R16
     - Packets cancelled by a pause go back to pending entries that have
       been refilled, so descriptors are overwritten and cells leak.
     - high
     - A descriptor stays in its pending entry, counted against the limits,
       until its first beat leaves. A cancel only moves the class's fetch
       pointer back.
     - Top-level test ``pfc_unstarted`` (ready held low, twelve short packets
       fetched, then a pause, in six rounds).
   * - R17
     - A shaped queue within its rate is sent to the tail after one packet
       because its bucket is cold, and falls far below its fair share.
     - high
     - A cold queue leaves the head while its refill is computed, so the
       class does not wait (R4), and returns to the front of its class list,
       not the tail, with its deficit kept.
     - Top-level test ``shape_fair`` (a queue shaped to 100 Gb/s and an
       unshaped queue, both with 64-byte packets, and a third queue, under
       the fairness check).
   * - R18
     - The egress and the free engine finish the last two copies of a
       multicast packet in one cycle. Each sees the other's old count and
       the chain is never freed (or, with forwarding both ways, freed
       twice).
     - high
     - All copy completions go through one read-modify-write pipeline, which
       alone hands the chain back.
     - Reference count unit test ``cell_refs`` (egress and flush
       completions of the last two copies offered in one cycle, the packet
       retired exactly once) and ``queue_manager`` (a flushed multicast copy
       goes to that pipeline, never to the free engine). Top-level test
       ``mcast_flush`` moves a real flush of one copy's queue across the
       egress of the other copy one cycle per step, and fails unless each
       copy is seen done last and some step has both done in one cycle
       (seed 1: two such steps, one for each packet length).
       Multicast test ``mcast_flush_busy`` flushes the last copies of
       multicast packets (917 on seed 1) while the egress reports a release
       in almost every cycle, and checks that each shared release comes
       after the queue release of its packet's flushed copy.
   * - R19
     - Lossless multicast with a large fan-out uses up the descriptors while
       its cell counts stay below XOFF.
     - high
     - Lossless descriptors are counted per (ingress port, priority) and
       raise XOFF like cells.
     - Admission unit test ``admission`` (the count of every pair checked
       in every cycle) and flow control unit test ``pfc`` (XOFF from random
       descriptor counts). Top-level test ``mcast_xoff``: lossless
       multicast to 16 stalled (not paused) ports raises XOFF at the fourth
       packet, on the descriptors alone.
   * - R20
     - A port is shaped to 50 Gb/s and its bucket pipeline takes 12 cycles.
       The result of the first of five charges in flight sets the margin to
       the level that charge alone left and the later charges are lost, so
       seven more packets pass while the level is down to -315 bytes.
     - high
     - Each class and port bucket keeps the bytes of its charges still in
       flight. A result sets the margin to its capped level less all of
       them, every charge lowers the margin in the cycle after its decision,
       and the open cycle is taken from the newest result only.
     - Shaper unit test ``shaper`` (an exact bucket per node, at most one
       charge past the closing one). Top-level tests ``shape_close25``,
       ``shape_close50``, ``shape_close100`` and ``shape_close100_cir``
       (port, EIR and CIR buckets under congestion with 64-byte packets,
       at most one packet past a closing decision, long-run rate within
       0.05 %).
   * - R21
     - A lone 25 Gb/s queue of 64-byte packets is picked in its open cycle
       and its charge closes the bucket for 11 cycles. Its next picks come 2
       and 4 cycles later, before the level stage has a result, and are
       served from a closed bucket.
     - high
     - Every update sees the queue's previous charge through the level
       stage, and a pick that finds the bucket closed is voided. The charge
       also foresees the open cycle after the next charge, so the class is
       held until then and the voided pick is saved in the common case.
     - Scheduler unit test ``sched_shape`` (lone queues at 100, 25, 17.3,
       13 and 1 Gb/s and 10 Mb/s checked against exact levels at every pop,
       an error for any pop from a closed bucket), queue bucket unit tests
       ``queue_shaper`` and ``queue_shaper_narrow`` (every gate against the
       exact level, deferred charges and voids counted) and top-level test
       ``shape_hot``. Top-level tests ``shape_loop`` (lone queues at 25, 50
       and 100 Gb/s with 64-byte packets one at a time, and waits just past
       the soon window and the rejoin lead) and ``shape_loop_together``,
       which has not been run on the present RTL.
       Every test that runs the queue buckets also checks the assertions
       ``a_charge_from_open_bucket`` and ``a_one_void_per_closing``.
   * - R22
     - A 1 Mb/s queue with a 1 MiB burst stores a full cycle 3.57e9 cycles
       ahead, which a 32-bit counter reads as past, so 1 MiB leaves at line
       rate.
     - high
     - No record holds a future cycle. A record is full only when an
       operation found it at the burst, which stays true until a charge,
       and a wait in the wheel is cut at a quarter of the counter.
     - Unit test ``queue_shaper_narrow`` (16-bit counter, cut waits, every
       level against the exact one) and top-level test ``shape_sparse`` (a
       1 Mb/s bucket after 330,000 idle cycles) and ``shape_sparse_time16``
       (across wraps of a 16-bit counter). The largest burst at 1 Mb/s
       across many wraps has no test yet.
   * - R23
     - A queue shaped to 25 Gb/s with a burst of one charge beside an
       unshaped queue with a quantum of 9,216 sends one packet per round of
       144 packets of the other.
     - medium
     - A closed queue with deficit left keeps its turn. Alone in its class
       it stays at the head and the class is held, with others it waits in
       the wheel and comes back to the front.
     - Unit test ``sched_shape`` (a class of two shaped and two unshaped
       queues) and top-level test ``shape_beside`` (a 25 Gb/s queue beside
       a quantum of 9,216, rate within 0.05 % with the burst that the
       specification states, and the fairness bound for both), which has not
       been run on the present RTL.
   * - R24
     - A ``SET_SHAPER`` of a 1 Mb/s queue waiting after a jumbo packet has
       no effect for 74 ms, and a closed 100 Gb/s queue set to 1 Mb/s later
       releases a whole burst.
     - medium
     - A setting fills the bucket, and a queue waiting in the wheel or in
       flight comes back at once. Its generation tag changes, so its older
       wheel entry is dropped when it returns.
     - Top-level test ``shape_move`` (moves of a queue that waits in the
       wheel), ``shape_wait_cmds`` (moves, flushes and deletes of waiting
       queues), ``shape_reset`` and ``shape_set`` (settings up and down
       while held, in flight and in the wheel). Top-level test
       ``shape_set_twice`` sets a queue twice within one wait, the second
       time while the older wheel entry of the first still waits.
   * - R25
     - 1,024 queues shaped to 0.19 Gb/s on 16 ports with 64-byte packets.
       Every charge empties its queue, so each packet brings an activation
       and a return (0.7 of each per cycle), and one path of one pass per
       cycle is full in 20 % of the cycles and holds the ingress in 32 %.
     - high
     - The activation path has two lanes, one for activations and moves and
       one for returns and migrations, each taking one queue per cycle. Only
       appends share the link write port, and an activation that finds its
       queue away or listed takes no append. A return from the wheel settles
       in a slot of its own, so the return lane stays at one per cycle.
     - Top-level test ``shape_load`` (1,024 queues at full load, every queue
       within 0.05 % of its rate) and ``shape_empty`` (every 64-byte packet
       finds its shaped queue empty at 200 Gb/s over 1,024 queues, no cycle
       in which the scheduler refuses an activation, every queue at its
       rate).
   * - R26
     - A queue comes back from the wheel empty while the activation of its
       next packet, in the other lane, reads it as still in the wheel and is
       absorbed. The return then drops the queue, which holds a packet in no
       list and gets no further activation.
     - high
     - Returns go first. An activation compares its queue with every stage
       of the return lane, and one that meets a return of its own queue
       merges into it, so the return holds packets and appends the queue.
       Changes made by one lane's last stage in the cycle in which the other
       lane reads are forwarded.
     - Top-level test ``shape_meet`` (an activation in every cycle from two
       before to two after the queue's return from the wheel and from
       flight, and activations held behind another queue's append while
       their queue comes back from the wheel, so that they merge into its
       return; every packet leaves). Assertions in the activation path (no
       absorb and no move passes a return of its queue, a queue is in the
       return lane at most once, no queue is appended twice), and at the
       top level that a queue with packets is in a list, in flight or in
       the wheel (one queue checked per cycle).
   * - R27
     - A move of a queue waiting in the wheel of class A meets that queue's
       expiry in the other lane. The return appends it to A with the node of
       class B already written, A's moved count stays zero, and a later
       migration takes the count below zero.
     - high
     - A move waits while its queue is in any stage of the return lane, and
       so does a delete, which also holds a return that has not yet read the
       live bit. A flush needs no wait, because a returning queue that it
       has emptied leaves its list at its first pick without a decision.
     - Top-level test ``shape_meet`` (a move, a flush and a delete of a
       waiting queue in every cycle from two before to two after its
       expiry, packets leave by the new port, moved counts back at zero).
       Assertions that every append and every served queue use the queue's
       current node and that no delete meets a return that has read its
       live bit.
   * - R28
     - A queue's activation waits for the link write port behind rotations,
       while its move, which needs no append, completes first, so the move
       no longer follows the insert ahead of it.
     - high
     - Activations and moves share one lane in stream order, so a move never
       passes an activation of its queue. An append carries the node read
       as its queue entered the last stage.
     - Top-level test ``shape_meet`` (an enqueue to an empty queue followed
       at once by its move, with rotations of other queues in both classes
       holding the link write port, every packet leaves by its port).
   * - R29
     - A 1 Mb/s queue waits 31 M cycles after a jumbo packet and software
       sets it four times within 2,000 cycles. With a tag of two bits and
       no limit the fourth setting reuses the tag of the first wait, so
       that entry matches again and returns the queue at a stale time or
       twice.
     - high
     - The wheel asks for the queue's tag as it moves an entry between
       levels or files it again, and makes a stale entry due at once, so
       it lives at most 66,048 cycles. The stale flag of each queue counts
       its stale entries, and a setting that would pass that count is
       held until the stale entry is dropped, so every setting takes
       effect within 66,048 cycles. The tag stays one bit wide: a second
       bit would double the four node memories of the wheel (128 more
       macros in the full build) and bring only the second and third
       setting within one span back at once, with the same bound.
     - Top-level test ``shape_set_many`` (rounds of two, three and four
       settings of a 1 Mb/s queue within the wait after a jumbo packet,
       each held setting in effect within the bound and every departure
       within the bucket in force), ``shape_set_twice``, unit test
       ``wheel`` (entries marked stale return within the bound) and the
       assertions ``a_returned_once`` and ``a_insert_once``.
   * - R30
     - Ports 2 and 3 are disabled and their queues moved to port 0, so
       sixteen or more classes hold moved queues and cannot be picked.
       Visits of one per 16 cycles for each of them take every link-RAM
       read and write, beside the other ports' 0.6 pops and appends per
       cycle.
     - medium
     - Visits go round robin over the classes with a moved count, at most
       one in 16 cycles, in cycles without a pick. A visit that finds no
       such cycle for 16 more cycles holds the picks for one, so visits
       take at most one decision slot in 32. The specification states the
       bound of 32 cycles per class that holds moved queues.
     - Top-level test ``move_visits`` (the 256 queues of a disabled port's
       eight classes moved beside 64-byte traffic on the other ports, the
       visit bound checked at every visit and the other ports' packets per
       cycle measured with and without the visits) and the assertions
       ``a_visit_spaced``, ``a_visit_within_wait`` and
       ``a_forced_visit_taken``.
   * - R31
     - An activation into a class list that is not empty waits while a
       rotation holds the link port or a return takes the append port. With
       heads rotating at every pick and returns behind them, the activation
       waits without bound, and its first pop misses the service bound.
     - medium
     - An activation that has waited 29 cycles holds the picks for one
       cycle, and the return lane yields the append port two cycles later,
       when the link port is free. A forced visit in the same cycle goes
       first. An activation waits at most 32 cycles, and the specification
       states the first pop by ``a + 6 + H + W`` with ``H`` = 32.
     - Unit test ``sched`` (activations against a rotation in every cycle,
       the worst wait and the forced slots measured) and the assertions
       ``a_append_within_wait`` and ``a_forced_append_taken``.
