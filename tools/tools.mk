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

# Synthesis of the build of file list $(2) under constraints $(3), into folder
# $(1), with Liberty files $(4) (macros last). The run's log stays in the
# folder, and the worst thousand endpoints are added to its summary as lines
# "path SLACK START END". A constraint that synthesis could not apply fails
# the run.
SYNTH_RUN = TMPDIR=/tmp gatesyn tools/synth.tcl $(1) $(3) $(2) $(JOBS) $(4) >$(1)/synth.log 2>&1 \
  && { ! grep -m5 'SDC-002' $(1)/synth.log || { echo "constraints not applied, see $(1)/synth.log"; false; }; } \
  && sed -n '/^SYNTH-PATHS-BEGIN$$/,/^SYNTH-PATHS-END$$/p' $(1)/synth.log \
     | sed -n 's/^Endpoint \(.*\), slack \([^,]*\), from \(.*\)$$/path \2 \3 \1/p' >>$(1)/summary.txt
