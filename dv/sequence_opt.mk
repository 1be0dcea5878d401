# Read by the make of a Verilator model after the model's own makefile (the
# Makefile passes it with -MAKEFLAGS for the top-level testbenches).
#
# Verilator inlines every task that a process calls, so a test sequence with
# its helper tasks becomes one coroutine of many thousand lines of C++. When
# all the top-level tests shared one process, GCC took about 25 minutes over
# that one function at Verilator's -Os. A sequence spends most of its time
# waiting for clock edges, so little is lost at -O0. The files of the model that hold the testbench's
# processes with timing compile at SEQUENCE_CXX_OPT; the other files, with
# the design's evaluation, keep OPT_FAST.
SEQUENCE_CXX_OPT ?= -O0

sequence_sources := $(shell grep -l '_eval_initial__TOP__[A-Za-z0-9_]*Vtiming' \
  $(addsuffix .cpp,$(VM_CLASSES_FAST)) 2>/dev/null)
sequence_objects := $(sequence_sources:.cpp=.o)

$(sequence_objects): OPT_FAST := $(SEQUENCE_CXX_OPT)
# The precompiled header is built with OPT_FAST, and GCC rejects it for a
# file compiled with other flags. The file includes the header itself.
$(sequence_objects): VK_PCH_I_FAST :=
