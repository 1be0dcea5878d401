Test plan
=========

The tests that run today are listed with their checks in the testbench's own
description (``dv/README.rst``) and in ``dv/tests.mk``. This page lists the
cases that the parts still to be built must be tested with, so that each
fault found in review has its test waiting. Each case names the finding of
the design review that it covers (see ``doc/design_review.rst``).

Shaping
-------

.. list-table::
   :header-rows: 1

   * - Case
     - Check
     - Finding
   * - A lone queue shaped at rates from 1 Mb/s to 100 Gb/s over 850,000
       cycles
     - Long-run rate within 0.05 %, every departure within 8 cycles of the
       model's ideal time
     - R7
   * - A 1 Mb/s queue with sparse arrivals, and a 1 Mb/s bucket after a long
       idle with the cycle counter wrapped (small ``TIME_W``)
     - Departures at the ideal times, the bucket back exactly at its cap
     - R6
   * - 512 queues shaped to 0.19 Gb/s on one 100 Gb/s port with 64-byte
       packets
     - The port reaches line rate
     - R4
   * - A hot queue crossing zero tokens
     - No over-service
     - R5
   * - 1,024 shaped queues with shaped classes and ports at full load
     - Every shaped rate within 0.05 %, no wheel FIFO overflow
     - R8
   * - A shaped queue within its rate and an unshaped queue in one class,
       both backlogged with 64-byte packets
     - The fairness bound holds for both
     - R17

Multicast and flush
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Check
     - Finding
   * - Lossy multicast to 16 ports until the descriptors run out, then
       lossless traffic with headroom configured
     - No lossless drop
     - R11
   * - The last two copies of a multicast packet finish in one cycle, one at
       the egress and one by a flush command, at the top level
     - The chain is freed exactly once and its accounting released
     - R18
   * - A flush of a queue that holds most of the buffer in 64-byte packets
       behind a stalled port, while the other ports send 64-byte packets
       and the egress ends a packet in every cycle
     - The flush completes within 16 cycles per discarded cell plus 200,
       with one release per discarded packet
     - none
