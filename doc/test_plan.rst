Test plan
=========

The tests that run are listed with their checks in the testbench's own
description (``dv/README.rst``) and in ``dv/tests.mk``, and every finding of
the design review names the registered tests that cover it (see
``doc/design_review.rst``). This page lists the cases that still wait for a
test. The queue shaping tests that cover R4 to R8 are registered, and those
that still fail are listed in the known issues of the README.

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
   * - Random flush, delete and move commands on multicast queues under
       random multicast traffic in which copies in flight can be alike in
       ingress port, priority and cells, and moves that put two copies of
       one packet on one port (``mcast_cmds_random`` keeps both apart)
     - Every copy leaves once or is counted dropped, and cells are
       conserved at idle
     - R18
   * - A pick of a lone queue that finds its bucket still closed, at 25, 50
       and 100 Gb/s with 64-byte packets
     - The pick is voided, pops and charges nothing, and happens at most
       once per closing. The ports show only the departures, so this needs
       the queue bucket's unit testbench.
     - none
