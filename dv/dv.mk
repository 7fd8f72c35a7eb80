# Top-level testbench: its tests in both simulators and the target measurements.
# Included by the top Makefile, which gives BUILD_DIR, VERILATOR, SIM, the
# simulator templates and the test runner.

TB_TOP := mkl1_tb
TB_LIST := dv/tb/mkl1_tb.f
TOP_TESTS := dv/tests/top.list
TB_DIR := $(BUILD_DIR)/tb
TB_SOURCES := $(RTL_LIST) $(TB_LIST) $(wildcard rtl/*.sv rtl/*.svh dv/tb/*.sv dv/tests/*.f dv/tests/*.sv dv/tests/*.svh dv/ref/*.sv formal/*.sv dv/cover/*.sv dv/cover/*.f)

TB_BUILDS := full minimal
TB_PARAMS_full :=
TB_PARAMS_minimal := -GEnableSecded=0 -GEnablePartition=0 -GEnableCounters=0 -GEnablePrefetch=0

# Sizes that are tested but not shipped: two ways at full size, and the
# formal build's sizes with every option. Coverage runs them too, but its
# figures are given for the shipped builds only.
TB_TEST_BUILDS := ways2 small
TB_PARAMS_ways2 := -GNumWays=2
TB_PARAMS_small := -GNumThreads=2 -GNumSets=2 -GNumWays=2 -GNumMshrs=2 -GSbDepth=2 -GMqDepth=2 -GNumWbb=1

# Verilator starts every flop from a random value, as the simulator's two-state
# option does for the design.
TB_VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --build-jobs 2
TB_RUN_verilator = {flist} +verilator+seed+{seed} +verilator+rand+reset+2 {plusargs}
TB_RUN_$(TEAM_SIM) = $(SIM_CMD_$(TEAM_SIM)) $(TB_RANDOM_STATE_$(TEAM_SIM))
TB_FAIL_verilator := %Error|%Fatal
TB_FAIL_$(TEAM_SIM) = $(SIM_FAIL_$(TEAM_SIM))

# One Verilator binary per build. Its build runs with MAKEFLAGS cleared, so
# that Verilator passes its own -j to make under a parallel make as well.
tb_binary = $(TB_DIR)/verilator-$(1)/obj/sim

$(TB_DIR)/verilator-%/obj/sim: $(TB_SOURCES)
	@mkdir -p $(@D)
	@echo "  build  testbench, $* build, Verilator"
	@MAKEFLAGS= $(VERILATOR) $(TB_VERILATOR_FLAGS) -Mdir $(@D) -o sim --top-module $(TB_TOP) -f $(TB_LIST) \
	  $(TB_PARAMS_$*) >$(@D)/../build.log 2>&1 || { tail -n 40 $(@D)/../build.log; exit 1; }

# TEST LISTS
# A line of dv/tests/top.list is "name +plusarg... [known-issue[:SIM]]". The name
# is the test unless +test= gives it, and +build=NAME selects a build of
# TB_BUILDS or TB_TEST_BUILDS. A build that is not there gets a file list
# that does not exist, so its test fails. Each line becomes a line of the test runner's list for
# one simulator.
define tb_list_awk
BEGIN { count = split(buildparams, entries, ";");
  for (i = 1; i <= count; i++) {
    sub(/^ +/, "", entries[i]); at = index(entries[i], ":");
    if (at > 0) params[substr(entries[i], 1, at - 1)] = substr(entries[i], at + 1); } }
{ sub(/#.*/, ""); if (NF == 0) next;
  expect = "pass"; build = "full"; args = "";
  for (i = 2; i <= NF; i++) {
    if ($$i ~ /^known-issue(:|$$)/) expect = $$i;
    else if ($$i ~ /^\+build=/) build = substr($$i, 8);
    else args = args " " $$i;
  }
  if (args !~ /\+test=/) args = " +test=" $$1 args;
  if (!(build in params)) flist = "no-build-named-" build;
  else if (sim == teamsim) { flist = tblist; args = args " " params[build]; }
  else flist = bindir "/verilator-" build "/obj/sim";
  if (args ~ /^ *$$/) args = " -";
  print $$1, top, flist args, expect }
endef
export tb_list_awk

tb_make_list = awk -v sim=$(2) -v teamsim=$(TEAM_SIM) -v top=$(TB_TOP) -v tblist=$(TB_LIST) -v bindir=$(TB_DIR) \
  -v buildparams="$(foreach build,$(TB_BUILDS) $(TB_TEST_BUILDS),$(build):$(TB_PARAMS_$(build));)" "$$tb_list_awk" $(1)

# The top-level tests that took longest in the team simulator, from about
# 16 to 55 s of CPU time against a median of 7 s. They start first, longest
# first, so that none of them starts near the end of the list.
TB_FIRST ?= pf_join_class pf_reset pf_quiesce pf_snoop pf_way_disable pf_mshrs_full \
  model_prefetch_late_join room_aged_prefetch room_aged_busy pf_snoop_exact \
  pf_streams_store_distance1 pf_streams_store perf_stride pf_streams_load_distance8 pf_streams_load \
  pf_join_class_alone pf_join_class_after_writeback order_narrow_conflict perf_miss_pf err_retire_refused \
  reset_timed

# run_tb_list LIST SIM DIR: every test of LIST in one simulator
define run_tb_list
	@mkdir -p $(3)
	@$(call tb_make_list,$(1),$(2)) >$(3)/list
	@SIM_CMD='$(TB_RUN_$(2))' SIM_FAIL='$(TB_FAIL_$(2))' TEST_SIM=$(2) TEST_DIR=$(3) TEST_FIRST='$(TB_FIRST)' bash $(TEST_RUNNER) $(3)/list
endef

.PHONY: test-top test-top-$(TEAM_SIM) test-top-verilator tb-binaries perf-hit perf-miss snoop-latency park-progress targets

tb-binaries: $(foreach build,$(TB_BUILDS) $(TB_TEST_BUILDS),$(call tb_binary,$(build)))

test-top:
	@status=0; \
	$(MAKE) --no-print-directory test-top-$(TEAM_SIM) || status=1; \
	$(MAKE) --no-print-directory test-top-verilator || status=1; \
	exit $$status

test-top-$(TEAM_SIM):
	@test -r $(TOP_TESTS) || { echo "$(TOP_TESTS) is missing"; echo "0 passed, 1 failed"; exit 1; }
	@echo "== test-top: $(TOP_TESTS) on the simulator"
	$(call run_tb_list,$(TOP_TESTS),$(TEAM_SIM),$(TB_DIR)/top-$(TEAM_SIM))

test-top-verilator: tb-binaries
	@test -r $(TOP_TESTS) || { echo "$(TOP_TESTS) is missing"; echo "0 passed, 1 failed"; exit 1; }
	@echo "== test-top: $(TOP_TESTS) on Verilator"
	$(call run_tb_list,$(TOP_TESTS),verilator,$(TB_DIR)/top-verilator)

# TARGET MEASUREMENTS
# Each runs its stream on the full build. The meter in the testbench fails
# the run when a figure misses the requirement, and the target prints the
# figure from the log.
TB_TARGET_SIM ?= verilator
TB_TARGET_SEED ?= 1

define tb_target
$(1): $(if $(filter verilator,$(TB_TARGET_SIM)),$(call tb_binary,full))
	@mkdir -p $(TB_DIR)/$(1)
	@echo "$(2) +test=$(2) +seed=$(TB_TARGET_SEED)" >$(TB_DIR)/$(1)/top.list
	@$$(call tb_make_list,$(TB_DIR)/$(1)/top.list,$(TB_TARGET_SIM)) >$(TB_DIR)/$(1)/list
	@status=0; \
	SIM_CMD='$$(TB_RUN_$(TB_TARGET_SIM))' SIM_FAIL='$$(TB_FAIL_$(TB_TARGET_SIM))' TEST_DIR=$(TB_DIR)/$(1) \
	  bash $(TEST_RUNNER) $(TB_DIR)/$(1)/list || status=1; \
	grep -h "^$(1):" $(TB_DIR)/$(1)/$(2)/log || { echo "$(1): no figure in $(TB_DIR)/$(1)/$(2)/log"; status=1; }; \
	exit $$$$status

endef

$(eval $(call tb_target,perf-hit,perf_hit))
$(eval $(call tb_target,perf-miss,perf_miss))
$(eval $(call tb_target,park-progress,park_progress))

targets:
	@status=0; \
	for target in perf-hit perf-miss snoop-latency park-progress; do \
	  $(MAKE) --no-print-directory $$target || status=1; \
	done; \
	exit $$status

# Fragments: the way-disable target, coverage and mutants
include dv/tests/targets.mk
include dv/tests/coverage.mk
include dv/mutants/mutants.mk
include dv/ref/ref.mk
