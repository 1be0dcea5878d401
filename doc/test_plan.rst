Test plan
=========

The tests that run today are listed with their checks in the testbench's own
description (``dv/README.rst``) and in ``dv/tests.mk``. This page lists the
cases that the parts still to be built must be tested with, so that each
fault found in review has its test waiting. Each case names the finding of
the design review that it covers (see ``doc/design_review.rst``).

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
