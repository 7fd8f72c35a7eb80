# Commands of the team's synthesis, simulation and layout tools. The top
# Makefile and the test runner reach them only through these variables.

GATESYN ?= gatesyn
POPPY ?= poppy

# The team simulator's name, which the Makefile and the test fragments take
# as the default simulator
TEAM_SIM := poppy
FLOW_TOOLS = $(GATESYN) $(POPPY)

# ELABORATION CHECK
# $(call elab_cmd,TOP,SOURCES,PARAMS): refuses latches, logic loops, and
# undriven or multiply driven nets.
elab_cmd = $(GATESYN) lint --top $(1) --rules chip --no-latches $(2) $(addprefix -G ,$(3))

# SIMULATION
# Template for the test runner. It fills {top}, {flist}, {seed}, {params}
# (-GName=Value words), {plusargs} and {dir} (the test's own build folder),
# and fails the test on a non-zero exit or a log line that matches
# SIM_FAIL.
SIM_CMD_poppy = $(POPPY) sim --top {top} -f {flist} --seed {seed} {params} {plusargs}
SIM_FAIL_poppy = ^ERROR:
# The top-level testbench adds a random two-state start for the design.
TB_RANDOM_STATE_poppy = --two-state=random:{seed} --two-state-module mkl1_top

# SYNTHESIS
# The script takes its settings from the SYN_* variables that syn/syn.mk
# exports. A constraint that the tool cannot run is only a warning there
# (SDC-002), so the run fails on one.
synth_run = set -o pipefail; $(GATESYN) tools/synth.tcl 2>&1 | tee $$SYN_DIR/synth.log || exit 1; \
  if grep -n 'SDC-002' $$SYN_DIR/synth.log; then echo "synth: a constraint was not applied"; exit 1; fi
include tools/pnr.mk
