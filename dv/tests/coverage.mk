# Line and branch coverage of the RTL, and its cover points and those bound
# in from dv/cover/, in Verilator.
# Every top-level test and every unit test runs with coverage counting and
# writes its own data file. Each shipped build is reported on its own, over
# the points that its testbench binary holds, against the requirement. Only
# runs that reach their end write data, so a failing test adds nothing, and
# a failing run fails the target unless its list entry marks it known-issue
# in Verilator.
# Included by dv/dv.mk.
COV_DIR := $(BUILD_DIR)/coverage
COV_FLAGS := --coverage-line --coverage-user
COV_REQUIRED := 90
COV_WAIVERS := dv/tests/coverage_waivers.txt
COV_KNOWN_MISSES := dv/tests/coverage_known_misses.txt
VERILATOR_COVERAGE ?= verilator_coverage

# Parallel runs. COV_BUILD_JOBS is the build jobs of each top-level
# testbench, and COV_JOBS the unit builds and the runs at a time. On a busy
# machine a unit build has taken over 1800 s, so builds get a limit of their
# own.
COV_BUILD_JOBS ?= 2
COV_JOBS ?= 2
COV_TIMEOUT ?= 1800
COV_BUILD_TIMEOUT ?= 3600

# The runs start longest first, ordered by the times of the same tests in
# the team simulator when the test step has run before.
COV_TIMES_FROM := $(TB_DIR)/top-$(TEAM_SIM) $(BUILD_DIR)/tests/$(TEAM_SIM)/lists

cov_binary = $(COV_DIR)/tb-$(1)/obj/sim

# Verilator leaves -j off its own make call when it finds a jobserver in
# MAKEFLAGS, and then compiles one file at a time under make -j2, so the
# build runs with MAKEFLAGS cleared.
$(COV_DIR)/tb-%/obj/sim: $(TB_SOURCES)
	@mkdir -p $(@D)
	@echo "  build  testbench with coverage, $* build, Verilator"
	@TIMEFORMAT='%R %U %S'; { time MAKEFLAGS= $(VERILATOR) $(TB_VERILATOR_FLAGS) --build-jobs $(COV_BUILD_JOBS) $(COV_FLAGS) \
	  -Mdir $(@D) -o sim --top-module $(TB_TOP) -f $(TB_LIST) $(TB_PARAMS_$*) >$(@D)/../build.log 2>&1; } 2>$(@D)/../build.time \
	  || { tail -n 40 $(@D)/../build.log; exit 1; }
	@read -r wall user system <$(@D)/../build.time; \
	awk -v w=$$wall -v u=$$user -v s=$$system 'BEGIN { printf "  built  testbench with coverage, $* build, %.0f s, %.0f s CPU\n", w, u + s }'

# UNIT BUILDS
# Unit tests of one top, file list and parameters share one binary, so a
# unit testbench builds once however many tests it runs. The awk script
# writes the list of unit builds, in the test runner's form, and the list
# of unit runs, whose file list is the binary and whose parameters are
# built in.
COV_UNIT_LISTS := $(sort $(wildcard dv/unit/*/tests.list))
COV_UNIT_BUILD := MAKEFLAGS= $(VERILATOR) --binary --timing --assert -Wno-fatal $(COV_FLAGS) --build-jobs 2 -Mdir {dir}/obj -o sim \
  --top-module {top} -f {flist} {params}
COV_RUN := {flist} +verilator+seed+{seed} +verilator+coverage+file+{dir}/coverage.dat {plusargs}

define cov_unit_awk
{ sub(/#.*/, ""); if (NF == 0) next;
  if (NF < 4) { print "unit/" $$0 >runs; next }
  params = ""; args = "";
  for (i = 4; i < NF; i++) {
    if ($$i ~ /^-G/) params = params " " $$i;
    else if ($$i != "-") args = args " " $$i;
  }
  tag = params; gsub(/ -G/, ".", tag); gsub(/[^A-Za-z0-9_.-]/, "-", tag);
  key = $$2 tag;
  if ((key in flists) && flists[key] != $$3) { print "coverage: " key " has two file lists" >"/dev/stderr"; exit 1 }
  if (!(key in flists)) print key, $$2, $$3, (params == "" ? "-" : params), "pass" >builds;
  flists[key] = $$3;
  print "unit/" $$1, $$2, bindir "/" key "/obj/sim", (args == "" ? "-" : args), $$NF >runs }
endef
export cov_unit_awk

.PHONY: coverage coverage-binaries

coverage-binaries: $(foreach build,$(TB_BUILDS) $(TB_TEST_BUILDS),$(call cov_binary,$(build)))

# The two top-level testbenches build while the unit testbenches do, then
# every top-level and unit test runs in one pool, COV_JOBS at a time. A
# top-level run gets the random start of the test step's Verilator runs.
coverage:
	@echo "== coverage: $(TOP_TESTS) and the unit test lists, lines, branches and cover points"
	@rm -rf $(COV_DIR)/top $(COV_DIR)/unit $(COV_DIR)/unit-builds $(COV_DIR)/*.dat $(COV_DIR)/*.list $(COV_DIR)/runs.*
	@mkdir -p $(COV_DIR)/unit-builds
	@$(call tb_make_list,$(TOP_TESTS),verilator) | sed 's#$(TB_DIR)/verilator-#$(COV_DIR)/tb-#' | \
	  awk '{ $$1 = "top/" $$1; $$4 = "+verilator+rand+reset+2 " $$4; print }' >$(COV_DIR)/top.list
	@: >$(COV_DIR)/unit-builds.list; : >$(COV_DIR)/unit.list
	@for file in $(addsuffix /*/time,$(COV_TIMES_FROM)); do \
	  [ -r $$file ] || continue; \
	  case $$file in $(TB_DIR)/*) kind=top ;; *) kind=unit ;; esac; \
	  read -r seconds _ <$$file && echo "$$kind/$$(basename $$(dirname $$file)) $$seconds"; \
	done >$(COV_DIR)/times
	@awk -v builds=$(COV_DIR)/unit-builds.list -v runs=$(COV_DIR)/unit.list -v bindir=$(COV_DIR)/unit-builds \
	  "$$cov_unit_awk" /dev/null $(COV_UNIT_LISTS)
	@$(MAKE) --no-print-directory -j2 coverage-binaries & top_builds=$$!; \
	SIM_CMD='$(COV_UNIT_BUILD)' SIM_FAIL='$(SIM_FAIL_verilator)' TEST_DIR=$(COV_DIR)/unit-builds TEST_JOBS=$(COV_JOBS) \
	  TEST_TIMEOUT=$(COV_BUILD_TIMEOUT) bash $(TEST_RUNNER) $(COV_DIR)/unit-builds.list | sed -n '/^PASS/!s/^/  unit build: /p'; \
	wait $$top_builds
	@SIM_CMD='$(COV_RUN)' SIM_FAIL='$(TB_FAIL_verilator)' TEST_SIM=verilator TEST_DIR=$(COV_DIR) TEST_JOBS=$(COV_JOBS) \
	  TEST_TIMEOUT=$(COV_TIMEOUT) TEST_TIMES=$(COV_DIR)/times bash $(TEST_RUNNER) $(COV_DIR)/top.list $(COV_DIR)/unit.list \
	  >$(COV_DIR)/runs.log; echo $$? >$(COV_DIR)/runs.status; \
	awk '!/^PASS/ || /known issue, now passes/ { print "  runs: " $$0 }' $(COV_DIR)/runs.log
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
	@python3 dv/tests/coverage_report.py --runs $(COV_DIR)/top --run-log $(COV_DIR)/runs.log --run-status $$(cat $(COV_DIR)/runs.status) \
	  --table $(COV_DIR)/cover_points.txt $(COV_DIR)/merged.dat $(COV_WAIVERS) $(COV_KNOWN_MISSES) $(COV_REQUIRED) \
	  $(foreach build,$(TB_BUILDS),$(build)=$(COV_DIR)/$(build).dat) | tee $(COV_DIR)/report.txt; \
	exit $${PIPESTATUS[0]}
