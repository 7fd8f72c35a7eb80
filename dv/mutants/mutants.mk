# Mutants: one-line faults in copies of rtl/, each run against its test,
# a top-level test or a unit test of dv/unit.
# Included by dv/dv.mk. Only rows marked ci in the table run here; the
# runner takes MUTANT_SELECT=all or a list of ids for the rest.
MUTANT_DIR := $(BUILD_DIR)/mutants
MUTANT_JOBS ?= 2

.PHONY: mutants

mutants:
	@echo "== mutants: dv/mutants/mutants.tsv"
	@SIM_CMD='$(SIM_CMD_$(SIM)) $(TB_RANDOM_STATE_$(SIM))' UNIT_SIM_CMD='$(SIM_CMD_$(SIM))' SIM_FAIL='$(SIM_FAIL_$(SIM))' \
	  MUTANT_DIR=$(MUTANT_DIR) MUTANT_JOBS=$(MUTANT_JOBS) TB_LIST=$(TB_LIST) TOP_TESTS=$(TOP_TESTS) bash dv/mutants/run_mutants.sh

# Rows whose old text has moved in rtl/ take the nearest line with that text
.PHONY: mutants-relocate

mutants-relocate:
	@python3 dv/mutants/draw.py --relocate
