# Way-disable cost: a fully dirty way disabled under an all-hit stream of
# every thread, once per seed of WAY_DISABLE_SEEDS. The test prints the
# figures and fails when one misses the requirement. way-disable-pf runs it
# with the prefetcher on for every thread, and way-disable-stride replaces
# the all-hit stream with stride streams that the prefetcher follows. There
# the seed deals the four strides to the threads and moves each stream's
# start line. way-disable-dirty, and way-disable-dirty-minimal on the
# minimal build, make every line of every way dirty and run the all-hit
# stream over lines of every way, so the threads fetch the swept lines again
# and evict dirty victims of their own.
# Included by dv/dv.mk, which gives the list maker, the runner and the
# simulator templates.
WAY_DISABLE_SEEDS ?= 1 2 3
WAY_DISABLE_STRIDE_SEEDS ?= 1 2 3 4 5

# $(call way_disable_rule,TARGET,TEST,PLUSARGS,SEEDS[,BUILD]), BUILD full
# when not given
define way_disable_rule
.PHONY: $(1)

$(1): $(if $(filter verilator,$(TB_TARGET_SIM)),$(call tb_binary,$(or $(5),full)))
	@rm -rf $(TB_DIR)/$(1) && mkdir -p $(TB_DIR)/$(1)
	@for seed in $(4); do \
	  echo "$(2)_seed$$$$seed +test=$(2) $(3) +build=$(or $(5),full) +seed=$$$$seed"; \
	done >$(TB_DIR)/$(1)/top.list
	@$$(call tb_make_list,$(TB_DIR)/$(1)/top.list,$(TB_TARGET_SIM)) >$(TB_DIR)/$(1)/list
	@status=0; \
	SIM_CMD='$$(TB_RUN_$(TB_TARGET_SIM))' SIM_FAIL='$$(TB_FAIL_$(TB_TARGET_SIM))' TEST_DIR=$(TB_DIR)/$(1) \
	  bash $(TEST_RUNNER) $(TB_DIR)/$(1)/list || status=1; \
	for seed in $(4); do \
	  log=$(TB_DIR)/$(1)/$(2)_seed$$$$seed/log; \
	  figure=$$$$(grep -h '^way-disable:' $$$$log 2>/dev/null); \
	  if [ -z "$$$$figure" ]; then echo "$(1) seed $$$$seed: no figure in $$$$log"; status=1; \
	  else echo "$$$${figure/#way-disable:/$(1) seed $$$$seed:}"; fi; \
	done; \
	exit $$$$status

endef

$(eval $(call way_disable_rule,way-disable,way_disable_cost,,$(WAY_DISABLE_SEEDS)))
$(eval $(call way_disable_rule,way-disable-pf,way_disable_cost,+pf_enable=0xff,$(WAY_DISABLE_SEEDS)))
$(eval $(call way_disable_rule,way-disable-stride,pf_way_disable_cost,+moved_streams,$(WAY_DISABLE_STRIDE_SEEDS)))
$(eval $(call way_disable_rule,way-disable-dirty,way_disable_dirty,,$(WAY_DISABLE_SEEDS)))
$(eval $(call way_disable_rule,way-disable-dirty-minimal,way_disable_dirty,,$(WAY_DISABLE_SEEDS),minimal))

# Snoop bounds: snoop_latency with seed TB_TARGET_SEED, then snoop_stress
# with each seed of SNOOP_STRESS_SEEDS on the full and the minimal build.
# Every "snoop-latency:" line of their logs is printed but the lines of
# single snoops over a bound, which the logs keep.
SNOOP_STRESS_SEEDS ?= 1 2 3

.PHONY: snoop-latency

snoop-latency: $(if $(filter verilator,$(TB_TARGET_SIM)),$(call tb_binary,full) $(call tb_binary,minimal))
	@rm -rf $(TB_DIR)/snoop-latency && mkdir -p $(TB_DIR)/snoop-latency
	@{ echo "snoop_latency +test=snoop_latency +seed=$(TB_TARGET_SEED)"; \
	  for seed in $(SNOOP_STRESS_SEEDS); do \
	    echo "snoop_stress_seed$$seed +test=snoop_stress +seed=$$seed"; \
	    echo "snoop_stress_minimal_seed$$seed +test=snoop_stress +build=minimal +seed=$$seed"; \
	  done; } >$(TB_DIR)/snoop-latency/top.list
	@$(call tb_make_list,$(TB_DIR)/snoop-latency/top.list,$(TB_TARGET_SIM)) >$(TB_DIR)/snoop-latency/list
	@status=0; \
	SIM_CMD='$(TB_RUN_$(TB_TARGET_SIM))' SIM_FAIL='$(TB_FAIL_$(TB_TARGET_SIM))' TEST_DIR=$(TB_DIR)/snoop-latency \
	  bash $(TEST_RUNNER) $(TB_DIR)/snoop-latency/list || status=1; \
	for test in $$(awk '{ print $$1 }' $(TB_DIR)/snoop-latency/top.list); do \
	  log=$(TB_DIR)/snoop-latency/$$test/log; \
	  grep -h '^snoop-latency:' $$log 2>/dev/null | grep -v '^snoop-latency: over the bound' | grep . || \
	    { echo "snoop-latency: no figure in $$log"; status=1; }; \
	done; \
	exit $$status

# Stride prefetcher: the access rate of eight stride streams with the
# prefetcher off and on, and the share of prefetch fills used, which fail
# the test when they miss their targets. Further lines give the lines that
# demands found filled, joined late or missed, and the busy MSHRs, fill
# passes and main slots a cycle read inside the block.
.PHONY: perf-stride
$(eval $(call tb_target,perf-stride,perf_stride))
