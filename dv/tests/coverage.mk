# Line and branch coverage of the RTL, and its cover points and those bound
# in from dv/cover/, in Verilator.
# Every top-level test and every unit test runs with coverage counting and
# writes its own data file. Each shipped build is reported on its own, over
# the points that its testbench binary holds, against the requirement. Only
# runs that reach their end write data, so a failing test adds nothing.
# Included by dv/dv.mk.
COV_DIR := $(BUILD_DIR)/coverage
COV_FLAGS := --coverage-line --coverage-user
COV_REQUIRED := 90
COV_WAIVERS := dv/tests/coverage_waivers.txt
COV_KNOWN_MISSES := dv/tests/coverage_known_misses.txt
VERILATOR_COVERAGE ?= verilator_coverage

# Parallel runs. A unit test builds before it runs, with two build jobs, so
# its time limit covers the build too.
COV_BUILD_JOBS ?= 2
COV_JOBS ?= 2
COV_UNIT_JOBS ?= 1
COV_UNIT_TIMEOUT ?= 1800

cov_binary = $(COV_DIR)/tb-$(1)/obj/sim

$(COV_DIR)/tb-%/obj/sim: $(TB_SOURCES)
	@mkdir -p $(@D)
	@echo "  build  testbench with coverage, $* build, Verilator"
	@$(VERILATOR) $(TB_VERILATOR_FLAGS) --build-jobs $(COV_BUILD_JOBS) $(COV_FLAGS) -Mdir $(@D) -o sim \
	  --top-module $(TB_TOP) -f $(TB_LIST) $(TB_PARAMS_$*) >$(@D)/../build.log 2>&1 || { tail -n 40 $(@D)/../build.log; exit 1; }

COV_RUN_TOP := {flist} +verilator+seed+{seed} +verilator+rand+reset+2 +verilator+coverage+file+{dir}/coverage.dat {plusargs}
COV_RUN_UNIT := $(VERILATOR) --binary --timing --assert -Wno-fatal $(COV_FLAGS) --build-jobs 2 -Mdir {dir}/obj -o sim \
  --top-module {top} -f {flist} {params} && {dir}/obj/sim +verilator+seed+{seed} +verilator+coverage+file+{dir}/coverage.dat {plusargs}

.PHONY: coverage coverage-binaries

coverage-binaries: $(foreach build,$(TB_BUILDS),$(call cov_binary,$(build)))

coverage: coverage-binaries
	@echo "== coverage: $(TOP_TESTS) and the unit test lists, lines, branches and cover points"
	@rm -rf $(COV_DIR)/top $(COV_DIR)/unit $(COV_DIR)/*.dat
	@mkdir -p $(COV_DIR)/top
	@$(call tb_make_list,$(TOP_TESTS),verilator) | sed 's#$(TB_DIR)/verilator-#$(COV_DIR)/tb-#' >$(COV_DIR)/top/list
	@SIM_CMD='$(COV_RUN_TOP)' SIM_FAIL='$(TB_FAIL_verilator)' TEST_DIR=$(COV_DIR)/top TEST_JOBS=$(COV_JOBS) \
	  bash $(TEST_RUNNER) $(COV_DIR)/top/list | tail -n 2 || true
	@SIM_CMD='$(COV_RUN_UNIT)' SIM_FAIL='$(SIM_FAIL_verilator)' TEST_DIR=$(COV_DIR)/unit TEST_JOBS=$(COV_UNIT_JOBS) \
	  TEST_TIMEOUT=$(COV_UNIT_TIMEOUT) \
	  bash $(TEST_RUNNER) $(sort $(wildcard dv/unit/*/tests.list)) | tail -n 2 || true
	@files=$$(find $(COV_DIR)/top $(COV_DIR)/unit -name coverage.dat); \
	test -n "$$files" || { echo "coverage: no run wrote coverage data"; exit 1; }; \
	echo "  merge  $$(echo $$files | wc -w) data files"; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$files >$(COV_DIR)/merge.log 2>&1 || { cat $(COV_DIR)/merge.log; exit 1; }; \
	for build in $(TB_BUILDS); do \
	  build_files=$$(for file in $$(find $(COV_DIR)/top -name coverage.dat); do \
	    grep -q '$(COV_DIR)/tb-'$$build'/' $$(dirname $$file)/command && echo $$file; done); \
	  test -n "$$build_files" || { echo "coverage: no top-level run of the $$build build wrote data"; exit 1; }; \
	  $(VERILATOR_COVERAGE) --write $(COV_DIR)/$$build.dat $$build_files >>$(COV_DIR)/merge.log 2>&1 || { cat $(COV_DIR)/merge.log; exit 1; }; \
	done
	@python3 dv/tests/coverage_report.py --runs $(COV_DIR)/top --table $(COV_DIR)/cover_points.txt $(COV_DIR)/merged.dat $(COV_WAIVERS) $(COV_KNOWN_MISSES) $(COV_REQUIRED) \
	  $(foreach build,$(TB_BUILDS),$(build)=$(COV_DIR)/$(build).dat) | tee $(COV_DIR)/report.txt; \
	exit $${PIPESTATUS[0]}
