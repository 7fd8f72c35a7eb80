# Deliberate test bugs run against the reference checker before and after
# its order rules. Outside CI. Included by dv/dv.mk.
.PHONY: checker-bugs

checker-bugs:
	@echo "== checker-bugs: dv/ref/checker_bugs.tsv"
	@SIM_CMD='$(SIM_CMD_$(SIM)) $(TB_RANDOM_STATE_$(SIM))' TRACE_CMD='$(SIM_CMD_$(SIM))' SIM_FAIL='$(SIM_FAIL_$(SIM))' \
	  TOP_TESTS=$(TOP_TESTS) CHECKER_BUG_DIR=$(BUILD_DIR)/checker-bugs bash dv/ref/checker_bugs.sh
