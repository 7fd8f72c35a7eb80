# Protocol models, checked with rumur outside CI

MODEL_DIR := model
MODEL_BUILD ?= $(BUILD_DIR)/model
MODEL_NAMES := msg pipe
MODEL_TIME_LIMIT ?= 300
MODEL_THREADS ?= 2
RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -mcx16

# The message model checks progress with a liveness property. The pipeline
# model spends budgets and stops, so a state that cannot drain stutters.
MODEL_DEADLOCK_msg := stuck
MODEL_DEADLOCK_pipe := stuttering

.PHONY: model $(addprefix model-,$(MODEL_NAMES))

model: $(addprefix model-,$(MODEL_NAMES))

$(addprefix model-,$(MODEL_NAMES)): model-%: $(MODEL_DIR)/%.m
	@mkdir -p $(MODEL_BUILD)
	@command -v $(RUMUR) > /dev/null || { echo "model: $(RUMUR) not found (apt-get install rumur)"; exit 1; }
	$(RUMUR) --quiet --deadlock-detection $(MODEL_DEADLOCK_$*) --threads $(MODEL_THREADS) \
	  --output $(MODEL_BUILD)/$*.c $<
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
