# Formal proofs of the formal build. Included by the top Makefile,
# which gives BUILD_DIR and RTL_LIST.

SBY ?= sby
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_LIST ?= formal/proofs.list
FORMAL_SOURCES := formal/mkl1_formal_pkg.sv formal/mkl1_props.sv formal/mkl1_props_bind.sv formal/mkl1_formal_top.sv \
  formal/mkl1_formal_start.sv formal/mkl1_formal_holds.sv formal/mkl1_formal_prefetch_unit.sv \
  formal/mkl1_formal_arb.sv
FORMAL_TIMEOUT ?= 900
FORMAL_JOBS ?= $(shell nproc)

# The longest tasks, started ahead of the list order. In CI prefetch_rules
# took 306 s of CPU time, and the other three ran into the time limit.
FORMAL_FIRST ?= reach_ack prefetch_rules reach_fill evict_refill

# Each task of the list runs in its own folder under FORMAL_DIR. The tool
# reads the design through an absolute file list, so no sources are copied.
formal:
	@echo "== formal: $(FORMAL_LIST)"
	@command -v $(SBY) >/dev/null || { echo "formal: $(SBY) is not installed"; echo "0 passed, 1 failed"; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/mkl1_* $(FORMAL_DIR)/*.run $(FORMAL_DIR)/*.log $(FORMAL_DIR)/*.time
	@{ echo "+incdir+$(CURDIR)/rtl"; grep '\.sv$$' $(RTL_LIST) | sed 's#^#$(CURDIR)/#'; \
	  printf '$(CURDIR)/%s\n' $(FORMAL_SOURCES); } >$(FORMAL_DIR)/files.f
	@cp formal/mkl1.sby $(FORMAL_DIR)/mkl1.sby
	@FORMAL_FIRST='$(FORMAL_FIRST)' bash formal/run_proofs.sh $(FORMAL_DIR) $(FORMAL_LIST) $(FORMAL_TIMEOUT) $(FORMAL_JOBS)
