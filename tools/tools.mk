# Commands of the simulator and of synthesis, for the Makefile

# Tools that CI needs on the path
TOOL_COMMANDS := gatesyn poppy

# Elaboration check of one build: refuses latches, combinational loops and
# undriven or multiply driven nets, also in logic that no output reads. $(1)
# is the file list of the build.
ELAB_CHECK = gatesyn lint --top $(TOP) --rules chip --no-latches --portable --threads $(JOBS) -f $(1)

# Compile and run one test in the simulator.
# $(1) top, $(2) file list, $(3) C files, $(4) seed, $(5) plusargs
SIM_RUN = poppy sim --top $(1) -f $(2) $(3) --seed $(4) --threads 1 --build-threads $(JOBS) $(5)

# Options that start the registers of module $(2) from random values drawn
# from seed $(1), for a test that sets _RANDOM_START
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module $(2)

# Lines of a simulator log that mean an $error, $fatal or failed assertion
SIM_ERROR_RE := ^(ERROR|FATAL):
