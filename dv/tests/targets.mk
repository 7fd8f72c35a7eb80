# Way-disable cost: a fully dirty way disabled under an all-hit stream of
# every thread, once per seed of WAY_DISABLE_SEEDS. The test prints the
# figures and fails when one misses the requirement. Included by dv/dv.mk,
# which gives the list maker, the runner and the simulator templates.
WAY_DISABLE_SEEDS ?= 1 2 3
WAY_DISABLE_DIR := $(TB_DIR)/way-disable

.PHONY: way-disable

way-disable: $(if $(filter verilator,$(TB_TARGET_SIM)),$(call tb_binary,full))
	@rm -rf $(WAY_DISABLE_DIR) && mkdir -p $(WAY_DISABLE_DIR)
	@for seed in $(WAY_DISABLE_SEEDS); do \
	  echo "way_disable_cost_seed$$seed +test=way_disable_cost +seed=$$seed"; \
	done >$(WAY_DISABLE_DIR)/top.list
	@$(call tb_make_list,$(WAY_DISABLE_DIR)/top.list,$(TB_TARGET_SIM)) >$(WAY_DISABLE_DIR)/list
	@status=0; \
	SIM_CMD='$(TB_RUN_$(TB_TARGET_SIM))' SIM_FAIL='$(TB_FAIL_$(TB_TARGET_SIM))' TEST_DIR=$(WAY_DISABLE_DIR) \
	  bash $(TEST_RUNNER) $(WAY_DISABLE_DIR)/list || status=1; \
	for seed in $(WAY_DISABLE_SEEDS); do \
	  log=$(WAY_DISABLE_DIR)/way_disable_cost_seed$$seed/log; \
	  figure=$$(grep -h '^way-disable:' $$log 2>/dev/null); \
	  if [ -z "$$figure" ]; then echo "way-disable seed $$seed: no figure in $$log"; status=1; \
	  else echo "$${figure/#way-disable:/way-disable seed $$seed:}"; fi; \
	done; \
	exit $$status

# Stride prefetcher: the access rate of eight stride streams with the
# prefetcher off and on, and the share of prefetch fills used, which fail
# the test when they miss their targets. Further lines give the lines that
# demands found filled, joined late or missed, and the busy MSHRs, fill
# passes and main slots a cycle read inside the block.
.PHONY: perf-stride
$(eval $(call tb_target,perf-stride,perf_stride))
