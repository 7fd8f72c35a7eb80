# Commands of the team's synthesis, simulation and layout tools. The top
# Makefile and the test runner reach them only through these variables.

GATESYN ?= gatesyn
POPPY ?= poppy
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

# SYNTHESIS
# $(call synth_cmd,SCRIPT,ARGS): a synthesis script and its words.
synth_cmd = $(GATESYN) $(1) $(2)
