Test plan
=========

The tests that run today are listed with their checks in the testbench's own
description (``dv/README.rst``) and in ``dv/tests.mk``. This page lists the
cases that the parts still to be built must be tested with, so that each
fault found in review has its test waiting. Each case names the finding of
the design review that it covers (see ``doc/design_review.rst``).

No case is waiting here. Every finding of the design review names the
registered tests that cover it, and the queue shaping tests among them are
listed as known failures in ``dv/tests.mk`` until the queue shapers are in
the block.
