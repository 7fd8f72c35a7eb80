SHELL := /bin/bash
.DEFAULT_GOAL := all

TOP := mkl1_top
RTL_LIST := rtl/mkl1.f
BUILD_DIR ?= build

# Shipped builds, as parameters of the top
BUILDS := full minimal
BUILD_PARAMS_full :=
BUILD_PARAMS_minimal := EnableSecded=0 EnablePartition=0 EnableCounters=0 EnablePrefetch=0

VERILATOR ?= verilator
SLANG ?= slang
VERILATOR_WAIVERS := rtl/lint/verilator.vlt
SLANG_WAIVERS := -f rtl/lint/slang.f

SIM ?= $(TEAM_SIM)
TEST_LIST ?= dv/tests.list
TEST_RUNNER := dv/run_tests.sh

# FRAGMENT TARGETS
# Each of these comes from a make fragment. Until one defines it, the target
# fails rather than passing for want of a rule (model/ and formal/ are also
# folders, which make would call up to date). A rule that a fragment makes
# with eval replaces the stand-in, with a warning.
FRAGMENTS := $(filter-out build/%,$(wildcard */*.mk */*/*.mk))
FRAGMENT_TARGETS := synth model formal coverage mutants
fragment_rule = $(shell grep -lsE '^$(1)[[:space:]]*:' $(FRAGMENTS))

define missing_rule
$(1):
	@echo "make $(1): no make fragment defines this target" >&2; exit 1
endef

.PHONY: $(FRAGMENT_TARGETS)
$(foreach target,$(FRAGMENT_TARGETS),$(if $(call fragment_rule,$(target)),,$(eval $(call missing_rule,$(target)))))

include tools/flow.mk
-include syn/syn.mk
-include model/model.mk
-include dv/dv.mk
-include formal/formal.mk

# The same tests in Verilator, which also counts line and branch coverage
SIM_CMD_verilator = $(VERILATOR) --binary --timing --assert -Wno-fatal --build-jobs 2 -Mdir {dir}/obj -o sim --top-module {top} -f {flist} {params} && {dir}/obj/sim +verilator+seed+{seed} {plusargs}
SIM_FAIL_verilator = %Error|%Fatal

# DESIGN SOURCES
RTL_SOURCES := $(filter %.sv,$(shell cat $(RTL_LIST) 2>/dev/null))
RTL_PACKAGES := $(shell grep -lE '^\s*package\s' /dev/null $(RTL_SOURCES))
RTL_MODULES := $(filter-out $(RTL_PACKAGES),$(RTL_SOURCES))
RTL_UNLISTED := $(filter-out $(RTL_SOURCES),$(wildcard rtl/*.sv))

# Until the top exists, every listed module is checked alone, with the
# packages and the rest of rtl/ as a library. Then the top is checked in both
# builds. EACH=1 keeps checking every module alone.
EACH ?=
ifneq ($(filter rtl/$(TOP).sv,$(RTL_SOURCES))$(EACH),rtl/$(TOP).sv)
CHECK_UNITS := $(basename $(notdir $(RTL_MODULES)))
CHECK_BUILDS := full
check_sources = +incdir+rtl $(RTL_PACKAGES) -y rtl +libext+.sv rtl/$(1).sv
else
CHECK_UNITS := $(TOP)
CHECK_BUILDS := $(BUILDS)
check_sources = -f $(RTL_LIST)
endif

# CHECK RUNNER
# check NAME COMMAND...: runs the command into NAME's log, prints one line,
# and records a failure in the folder's list.
check_fn = check() { \
  local name=$$1 log=$(1)/$$1.log; shift; \
  if "$$@" >$$log 2>&1; then echo "  pass  $$name"; \
  else echo "  FAIL  $$name ($$log)"; head -n 40 $$log | sed 's/^/        /'; echo $$name >>$(1)/failed; fi; }; check

# check_start DIR, check_end DIR STEP: reset and report a step's failure list
define check_start
	@rm -rf $(1) && mkdir -p $(1) && touch $(1)/failed
	@test -n "$(CHECK_UNITS)" || { echo "no design sources listed in $(RTL_LIST)"; exit 1; }
	@for file in $(RTL_UNLISTED); do echo "  warning: $$file is not in $(RTL_LIST) and is not checked"; done
endef

define check_end
	@failures=$$(wc -l <$(1)/failed); \
	if [ $$failures -ne 0 ]; then echo "$(2): $$failures failed: $$(tr '\n' ' ' <$(1)/failed)"; exit 1; fi; \
	echo "$(2): every check passed"
endef

# LINT
LINT_DIR := $(BUILD_DIR)/lint

define lint_unit
	@$(call check_fn,$(LINT_DIR)) verilator-$(1)-$(2) $(VERILATOR) --lint-only -Wall $(VERILATOR_WAIVERS) $(call check_sources,$(1)) --top-module $(1) $(addprefix -G,$(BUILD_PARAMS_$(2)))
	@$(call check_fn,$(LINT_DIR)) slang-$(1)-$(2) $(SLANG) -Werror $(SLANG_WAIVERS) $(call check_sources,$(1)) --top $(1) $(addprefix -G ,$(BUILD_PARAMS_$(2)))

endef

# ELABORATION
ELAB_DIR := $(BUILD_DIR)/elab

define elab_unit
	@$(call check_fn,$(ELAB_DIR)) synthesis-$(1)-$(2) $(call elab_cmd,$(1),$(call check_sources,$(1)),$(BUILD_PARAMS_$(2)))

endef

.PHONY: all lint elab test tools clean help

# Commands that lint, elab and test need. They are looked for, not installed.
tools:
	@missing=""; \
	for tool in $(VERILATOR) $(SLANG) $(FLOW_TOOLS) sby yosys; do \
	  if command -v $$tool >/dev/null; then echo "  found  $$tool"; else echo "  MISSING  $$tool"; missing+=" $$tool"; fi; \
	done; \
	test -z "$$missing" || { echo "missing tools:$$missing"; exit 1; }

all: lint elab test mutants formal

lint:
	@echo "== lint: $(CHECK_UNITS) ($(CHECK_BUILDS))"
	$(call check_start,$(LINT_DIR))
	$(foreach unit,$(CHECK_UNITS),$(foreach build,$(CHECK_BUILDS),$(call lint_unit,$(unit),$(build))))
	$(call check_end,$(LINT_DIR),lint)

elab:
	@echo "== elab: $(CHECK_UNITS) ($(CHECK_BUILDS))"
	$(call check_start,$(ELAB_DIR))
	$(foreach unit,$(CHECK_UNITS),$(foreach build,$(CHECK_BUILDS),$(call elab_unit,$(unit),$(build))))
	$(call check_end,$(ELAB_DIR),elab)

# TESTS
# The runner's own lists, then the top-level tests, whose target for each
# simulator the verification fragment defines. The last line adds them up.
TEST_LISTS ?= $(TEST_LIST) $(sort $(wildcard dv/unit/*/tests.list))
TEST_TARGETS ?= $(if $(TOP_TESTS),test-top-$(SIM))
TEST_DIR := $(BUILD_DIR)/tests/$(SIM)

test:
	@echo "== test on $(SIM): $(TEST_LISTS) $(TEST_TARGETS)"
	@set -o pipefail; rm -rf $(TEST_DIR); mkdir -p $(TEST_DIR); status=0; \
	SIM_CMD='$(SIM_CMD_$(SIM))' SIM_FAIL='$(SIM_FAIL_$(SIM))' TEST_SIM=$(SIM) TEST_DIR=$(TEST_DIR)/lists TEST_ALLOW_EMPTY=$(if $(TEST_TARGETS),1) \
	  bash $(TEST_RUNNER) $(TEST_LISTS) | tee $(TEST_DIR)/lists.log || status=1; \
	for target in $(TEST_TARGETS); do \
	  TEST_ALLOW_EMPTY=1 $(MAKE) --no-print-directory $$target | tee $(TEST_DIR)/$$target.log || status=1; \
	done; \
	passed=0; failed=0; \
	for log in $(TEST_DIR)/*.log; do \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  if [ -z "$$line" ]; then echo "no summary line in $$log"; failed=$$((failed + 1)); status=1; continue; fi; \
	  set -- $$line; passed=$$((passed + $$1)); failed=$$((failed + $$3)); \
	done; \
	if [ $$((passed + failed)) -eq 0 ]; then echo "no test selected"; status=1; fi; \
	echo "$$passed passed, $$failed failed"; \
	exit $$status

clean:
	rm -rf $(LINT_DIR) $(ELAB_DIR) $(BUILD_DIR)/tests $(BUILD_DIR)/syn

help:
	@echo "make lint       Verilator -Wall and slang on the full and minimal builds"
	@echo "make elab       synthesis read of both builds: no latch, loop, undriven or multiply driven net"
	@echo "make test       every listed test (SIM=$(TEAM_SIM) or SIM=verilator)"
	@echo "make synth      synthesis of the full build with timing (outside CI)"
	@echo "make model      protocol models (outside CI)"
	@echo "make coverage   line and branch coverage of the tests"
	@echo "make formal     formal proofs"
