Test plan
=========

The tests that run are listed with their checks in the testbench's own
description (``dv/README.rst``) and in ``dv/tests.mk``, and every finding of
the design review names the registered tests that cover it (see
``doc/design_review.rst``). This page maps the rules of queue shaping to the
tests that check them, and lists the cases that still wait for a test.

Shaping rules and their tests
-----------------------------

The table takes each rule of Gunma-TM interface, Shaping (Buckets, Class and
port buckets, Queue buckets) that gives verification a number or a bound,
with the design review rows R20 to R24. A top-level test sees only the
ports, so it checks a rule through the departures at the egress, the
command completions and the shaper window. Where a rule changes nothing at
the ports, the table says so and names the unit test that comes closest.
The status is that of the simulator runs that ``dv/tests.mk`` registers.

.. list-table::
   :header-rows: 1
   :widths: 32 30 38

   * - Rule
     - Tests
     - What is checked, and what is not
   * - A bucket that stays idle is refreshed at least once every
       2^(``TIME_W`` - 2) cycles and is exactly full when next used
     - ``shape_idle``, ``shape_idle_time16`` (port bucket),
       ``shape_sparse``, ``shape_sparse_time16`` (queue bucket), unit tests
       ``shaper_narrow`` and ``queue_shaper_narrow``
     - The level read back, and the departures after the idle time, against
       the exact bucket. The largest burst at 1 Mb/s across many wraps (R22)
       has no test.
   * - Soon window: a lone queue whose bucket opens within 15 cycles stays
       at its class head, and the class's next decision is this queue's, in
       the open cycle
     - ``shape_loop`` (25, 50 and 100 Gb/s, waits of 11.4, 5.7 and 2.9
       cycles, and a wait of 16, one past the window), ``shape_hot``,
       unit test ``sched_shape``
     - Every departure within 8 cycles (plus 4 of the egress) of its ideal
       time and never before it. The window itself is not seen at the
       ports. A design with a smaller window passes as long as the wheel
       path meets the same bound.
   * - Rejoin lead: a queue that waits in the wheel is filed 8 cycles ahead
       of its open cycle, and its bucket is never marked open early
     - ``shape_loop`` (a wait of 16 cycles), ``shape_rates_time16``,
       ``shape_sparse``, ``shape_loop_together``
     - The same bound, for waits past the soon window. The case of
       ``shape_loop`` at a wait of 9 cycles (``+rejoin_lead``) falls within
       the soon window, so a lone queue there stays in its class and never
       meets the wheel.
   * - A queue with other queues behind it waits in the wheel even for a
       short wait, comes back to the front, and a wait shorter than the
       rejoin lead ends up to 8 cycles late
     - ``shape_beside`` (25 Gb/s, a wait of 11.4 cycles), ``shape_fair``,
       unit test ``sched_shape``
     - Rate within 0.05 % and the fairness bound. No top-level test bounds
       the lateness of such a wait, and none runs a wait shorter than the
       rejoin lead beside other queues.
   * - A closing costs at most one voided decision
     - Assertions ``a_charge_from_open_bucket``, ``a_closed_after_closing``
       and ``a_one_void_per_closing`` in every test that runs the queue
       buckets, and ``shape_voids`` at the ports
     - The bucket pipeline checks that every charge finds its bucket open,
       the queue shaper that a bucket reads closed only after a result
       below zero, and the queue scheduler that a queue voided at a closed
       bucket was charged since its last such void. ``sched_shape`` and the
       top-level shaping tests named in the known issues of the top-level
       README pass with them. ``shape_voids`` loses no decision at the
       ports.
   * - A class or port sends at most one packet past the decision that
       takes its bucket below zero, and opens at most 24 cycles after its
       level is back to zero
     - ``shape_lanes_port``, ``shape_lanes_class`` (at the egress),
       ``shape_close25``, ``shape_close50``, ``shape_close100``,
       ``shape_close100_cir``, ``shape_close50_mixed`` (at the shaper's
       input), ``shape_port``, unit test ``shaper``
     - At most one packet past a closing and the rate within 0.05 % with a
       burst of the largest charge plus 24 cycles of the rate. The 24-cycle
       opening bound is checked in the unit test only.
   * - ``SET_SHAPER`` of a queue fills its bucket, every decision after the
       completion is charged to it, and a queue that waits (held, in flight
       or in the wheel) comes back at once
     - ``shape_set``, ``shape_wait_cmds``, ``shape_set_twice``
     - The first departure within 100 cycles of the completion (decision
       and the delay to the first beat) in ``shape_set`` and
       ``shape_set_twice``, and every later departure within the new
       bucket. The hold of all decisions for 6 cycles is not seen
       at the ports and has no test.
   * - A setting that meets a queue in the wheel while the older entry of
       an earlier setting still waits does not bring it back, and the wait
       ends at most ``ceil((L + OVERHEAD) / R)`` cycles after the completion
     - ``shape_set_twice``
     - Two settings within one wait of 2,856 cycles (100 Mb/s), the second
       to 1 Gb/s or again to 100 Mb/s. The first departure after the second
       setting within 2,856 plus 100 cycles, and every departure within
       the new bucket and at most 9 plus 4 cycles behind it.
   * - Flush, delete and move of a waiting queue, and a reset, never return
       the queue twice
     - ``shape_wait_cmds``, ``shape_move``, ``shape_flush``,
       ``shape_reset`` (a known failure on its lateness bound)
     - Every departure within the bucket, at most 9 plus 4 cycles behind
       it, in order and once. A queue returned twice shows only where it
       breaks one of these, because a pick of a closed bucket is voided.

Cases waiting for a test
------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Check
     - Finding
   * - A flush of a queue that holds most of the buffer in 64-byte packets
       behind a stalled port, while the other ports send 64-byte packets
       and the egress ends a packet in every cycle
     - The flush completes within 16 cycles per discarded cell plus 200,
       with one release per discarded packet
     - none
   * - A pick of a lone queue that finds its bucket still closed, at 25, 50
       and 100 Gb/s with longer next packets
     - The assertions above check every voided pick, but only
       ``shape_hot`` (64 to 256 bytes at 10, 50 and 100 Gb/s) mixes
       lengths, and no test aims at this case
     - R21
   * - A shaped queue beside backlogged queues in its class at 50 and
       100 Gb/s, whose waits are shorter than the rejoin lead
     - Each wait ends at most 8 cycles after its open cycle
     - R23
   * - A queue bucket of 1 Mb/s with the largest burst, across many wraps
       of a 16-bit counter
     - Exactly full after the idle time, and every departure against the
       exact bucket
     - R22
