# Mutants: one-line faults in copies of rtl/, each run against its test.
# Included by dv/dv.mk. Only rows marked ci in the table run here; the
# runner takes MUTANT_SELECT=all or a list of ids for the rest.
MUTANT_DIR := $(BUILD_DIR)/mutants

.PHONY: mutants mutants-draw

mutants:
	@echo "== mutants: dv/mutants/mutants.tsv"
	@SIM_CMD='$(SIM_CMD_poppy) $(TB_RANDOM_STATE_poppy)' SIM_FAIL='$(SIM_FAIL_poppy)' \
	  MUTANT_DIR=$(MUTANT_DIR) TB_LIST=$(TB_LIST) TOP_TESTS=$(TOP_TESTS) bash dv/mutants/run_mutants.sh
