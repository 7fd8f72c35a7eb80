# Protocol models, checked with rumur outside CI

MODEL_DIR := model
MODEL_BUILD ?= $(BUILD_DIR)/model
MODEL_NAMES := msg pipe pipe_prefetch pipe_shortage
MODEL_TIME_LIMIT ?= 300
MODEL_THREADS ?= $(shell nproc)
RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -mcx16
# Unpacked states take more memory and were checked about a fifth faster
MODEL_RUMUR_FLAGS := --pack-state off

# The message model checks progress with a liveness property. The pipeline
# model spends budgets and stops, so a state that cannot drain stutters.
MODEL_DEADLOCK_msg := stuck
MODEL_DEADLOCK_pipe := stuttering
MODEL_DEADLOCK_pipe_prefetch := stuttering
MODEL_DEADLOCK_pipe_shortage := stuttering

# The pipeline model runs three times. The first run has four core, peer or
# maintenance events and no hardware prefetch. The second has one prefetch
# and three core or peer events, with no maintenance request to stay within
# the time limit. The third has one prefetch, one burst of misses of other
# sets and two of the others, so that MSHRs run short. Each run's budgets
# are set in a copy of the model, and a budget that cannot be set stops the
# run.
MODEL_SOURCE_msg := msg
MODEL_SOURCE_pipe := pipe
MODEL_SOURCE_pipe_prefetch := pipe
MODEL_SOURCE_pipe_shortage := pipe
MODEL_BUDGETS_pipe := PrefetchBudget=0 OtherBudget=0 OrdinaryBudget=4
MODEL_BUDGETS_pipe_prefetch := PrefetchBudget=1 OtherBudget=0 OrdinaryBudget=3 MaintBudget=0
MODEL_BUDGETS_pipe_shortage := PrefetchBudget=1 OtherBudget=1 OrdinaryBudget=2

.PHONY: model $(addprefix model-,$(MODEL_NAMES))

model: $(addprefix model-,$(MODEL_NAMES))

$(addprefix model-,$(MODEL_NAMES)): model-%: $(MODEL_DIR)/msg.m $(MODEL_DIR)/pipe.m
	@mkdir -p $(MODEL_BUILD)
	@command -v $(RUMUR) > /dev/null || { echo "model: $(RUMUR) not found (apt-get install rumur)"; exit 1; }
	@cp $(MODEL_DIR)/$(MODEL_SOURCE_$*).m $(MODEL_BUILD)/$*.m
	@for budget in $(MODEL_BUDGETS_$*); do \
	  name=$${budget%%=*}; value=$${budget#*=}; \
	  sed -i -E "s/^( +$$name: )[0-9]+;/\1$$value;/" $(MODEL_BUILD)/$*.m; \
	  grep -qE "^ +$$name: $$value;" $(MODEL_BUILD)/$*.m || { echo "model $*: cannot set $$name"; exit 1; }; \
	done
	$(RUMUR) --quiet --deadlock-detection $(MODEL_DEADLOCK_$*) --threads $(MODEL_THREADS) \
	  $(MODEL_RUMUR_FLAGS) \
	  --output $(MODEL_BUILD)/$*.c $(MODEL_BUILD)/$*.m
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	@start=$$(date +%s); \
	timeout $(MODEL_TIME_LIMIT) $(MODEL_BUILD)/$* > $(MODEL_BUILD)/$*.log 2>&1; \
	status=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	grep -E 'states, .* rules fired' $(MODEL_BUILD)/$*.log | sed 's/^[[:space:]]*/model $*: /'; \
	echo "model $*: $${elapsed} s wall clock, log in $(MODEL_BUILD)/$*.log"; \
	if [ $$status -eq 124 ]; then echo "model $*: FAILED, over $(MODEL_TIME_LIMIT) s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$*.log; then \
	  grep -A2 'error trace for' $(MODEL_BUILD)/$*.log | tail -1; \
	  echo "model $*: FAILED"; exit 1; \
	fi; \
	echo "model $*: passed"
