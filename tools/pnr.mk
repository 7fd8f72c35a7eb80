# make pnr: synthesis of the full build with gatesyn, layout with laypnr under
# the stock OpenROAD-flow-scripts, the sign-off figures, eqcheck of the
# routed netlist against the RTL, and the synthesized netlist in Poppy. The
# layout settings and constraints are in pnr/. Included by tools/flow.mk.

LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_JOBS ?= 4

PNR_HOME := $(abspath pnr)
PNR_DIR = $(abspath $(BUILD_DIR)/pnr)
PNR_RESULTS = $(PNR_DIR)/results/asap7/mkl1/base
PNR_REPORTS = $(PNR_DIR)/reports/asap7/mkl1/base
PNR_SYNTH_DIR = $(PNR_DIR)/synth
PNR_NETLIST = $(PNR_SYNTH_DIR)/$(TOP).v

# The stock flow with this design's settings. Every make call of the flow
# goes through here, so the flow's own variables (libraries, cells) are read
# from it rather than written twice. Under OPENROAD_HIERARCHICAL the hook
# before the floorplan has laypnr keep the ports of the kept modules as the
# RTL has them, so that each module can be proved on its own. The setting is
# stored in the design and holds for the later steps.
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_HOME)/config.mk \
  PNR_HOME=$(PNR_HOME) WORK_HOME=$(PNR_DIR) OPENROAD_EXE=$$(command -v $(LAYPNR)) \
  SYNTH_NETLIST_FILES=$(PNR_NETLIST) NUM_CORES=$(PNR_JOBS) PRE_FLOORPLAN_TCL=$(abspath tools/pnr_keep_modules.tcl)
pnr_flow_var = $$($(pnr_flow) print-$(1) | sed -n 's/^$(1): //p')

# Gate-level simulation: the package for the testbench's types, the cell
# models, the macro models, and the testbench without the RTL and its
# bound properties.
PNR_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
PNR_GATES_TEST ?= hit_miss
PNR_GATES_SEED ?= 1

.PHONY: pnr pnr-synth pnr-layout pnr-signoff pnr-eqcheck pnr-gates

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@status=0; failed=""; \
	for step in pnr-synth pnr-layout pnr-signoff pnr-eqcheck pnr-gates; do \
	  echo "== $$step"; \
	  if ! $(MAKE) --no-print-directory $$step; then status=1; failed+=" $$step"; fi; \
	  if [ $$step = pnr-synth ] && [ $$status -ne 0 ]; then break; fi; \
	done; \
	echo "pnr: failed steps:$${failed:- none}"; \
	exit $$status

# SYNTHESIS FOR LAYOUT
# Registers keep their polarity, and the modules of SYNTH_KEEP_MODULES keep
# the ports of the RTL (--in-place), so that eqcheck can take the netlist one
# module at a time.
pnr-synth:
	@rm -rf $(PNR_SYNTH_DIR) && mkdir -p $(PNR_SYNTH_DIR)
	@set -f -o pipefail; \
	libs="$(call pnr_flow_var,WC_LIB_FILES)"; \
	dont_use="$(call pnr_flow_var,DONT_USE_CELLS)"; \
	tie_low="$(call pnr_flow_var,TIELO_CELL_AND_PORT)"; \
	tie_high="$(call pnr_flow_var,TIEHI_CELL_AND_PORT)"; \
	keep="$(call pnr_flow_var,SYNTH_KEEP_MODULES)"; \
	test -n "$$libs" || { echo "pnr-synth: the flow gave no libraries"; exit 1; }; \
	options=""; \
	for lib in $$libs; do options+=" --lib $$lib"; done; \
	for cell in $$dont_use; do options+=" --dont-use $$cell"; done; \
	for module in $$keep; do options+=" --keep $$module"; done; \
	test -z "$$keep" || options+=" --in-place"; \
	$(GATESYN) --top $(TOP) $$options --threads $(PNR_JOBS) --sdc $(PNR_HOME)/mkl1.sdc \
	  --same-polarity --reset rst_ni --tie-cells $$tie_low $$tie_high -D MKL1_SRAM_MACROS=1 \
	  --stat $(PNR_SYNTH_DIR)/cells.txt -o $(PNR_NETLIST) \
	  -f $(RTL_LIST) 2>&1 | tee $(PNR_SYNTH_DIR)/synth.log

# AREA BY UNIT
# Cells, flops and area of each kept module, from the cell report of
# pnr-synth. The script fails on a line it cannot read and on units that do
# not add up to the whole design.
unit_area_run = python3 tools/unit_area.py $(PNR_SYNTH_DIR)/cells.txt

# LAYOUT
# The netlist and constraints go in as the flow's synthesis results, and make
# is told not to rebuild them. Older results are removed first, because the
# flow would otherwise keep stages that are newer than the netlist.
pnr-layout:
	@test -s $(PNR_NETLIST) || { echo "pnr-layout: no netlist, run make pnr-synth"; exit 1; }
	@rm -rf $(PNR_DIR)/results $(PNR_DIR)/logs $(PNR_DIR)/reports $(PNR_DIR)/objects
	@mkdir -p $(PNR_RESULTS)
	@cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	@cp $(PNR_HOME)/mkl1.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "  layout  log in $(PNR_DIR)/flow.log"
	@$(pnr_flow) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish >$(PNR_DIR)/flow.log 2>&1 || \
	  { tail -n 30 $(PNR_DIR)/flow.log; exit 1; }
	@grep -E '^[0-9]_[0-9a-z_]+ +[0-9]+ +[0-9]+' $(PNR_DIR)/flow.log | sort -u || true

# SIGN-OFF FIGURES
pnr-signoff:
	@test -s $(PNR_RESULTS)/6_final.odb || { echo "pnr-signoff: no final layout, run make pnr-layout"; exit 1; }
	@$(pnr_flow) run RUN_SCRIPT=$(PNR_HOME)/signoff.tcl RUN_LOG_NAME_STEM=7_signoff >/dev/null 2>&1 || \
	  { tail -n 20 $(PNR_DIR)/logs/asap7/mkl1/base/7_signoff.log; exit 1; }
	@python3 $(PNR_HOME)/check_layout.py $(PNR_REPORTS) $(PNR_DIR)/logs/asap7/mkl1/base $(PNR_SYNTH_DIR)/cells.txt

# EQUIVALENCE
# One eqcheck job for each module of the routed netlist, against the RTL of
# that module at the parameters its parent gives it, with the modules below
# it and the SRAM macros compared at their pins. The flat design of over
# 250,000 cells gave no answer within an hour in one job.
PNR_EQ_DIR = $(PNR_DIR)/eqcheck
PNR_EQ_JOBS ?= $(PNR_JOBS)
PNR_EQ_BUDGET ?= 3600

pnr-eqcheck:
	@test -s $(PNR_RESULTS)/6_final.v || { echo "pnr-eqcheck: no routed netlist, run make pnr-layout"; exit 1; }
	@set -f; \
	cells=""; for lib in $(call pnr_flow_var,WC_LIB_FILES); do cells+=" --lib $$lib"; done; \
	macros=""; for lib in $(call pnr_flow_var,ADDITIONAL_LIBS); do macros+=" --macro-lib $$lib"; done; \
	python3 tools/eqcheck_units.py --netlist $(PNR_RESULTS)/6_final.v --top $(TOP) --file-list $(RTL_LIST) \
	  --work $(PNR_EQ_DIR) --define MKL1_SRAM_MACROS=1 $$cells $$macros \
	  --jobs $(PNR_EQ_JOBS) --threads 1 --budget $(PNR_EQ_BUDGET) --gatesyn $(GATESYN) --eqcheck $(EQCHECK)

# GATE-LEVEL SIMULATION
# The synthesized netlist takes the place of mkl1_top under its own name, and
# the testbench backdoor, which reaches into the RTL's arrays, keeps only its
# package. Every module of the netlist gets the suffix _gates, because the
# testbench binds checkers into RTL modules whose names the kept modules
# share.
# One top-level test runs on it, and a testbench of its own checks that the
# control outputs are known after a reset from an unknown start.
PNR_GATES_DIR = $(PNR_DIR)/gates

pnr-gates:
	@test -s $(PNR_NETLIST) || { echo "pnr-gates: no netlist, run make pnr-synth"; exit 1; }
	@rm -rf $(PNR_GATES_DIR) && mkdir -p $(PNR_GATES_DIR)
	@sed -E 's/\<(mkl1_[a-z0-9_]+)\>/\1_gates/g' $(PNR_NETLIST) >$(PNR_GATES_DIR)/$(TOP)_gates.v
	@grep -q '^module $(TOP)_gates(' $(PNR_GATES_DIR)/$(TOP)_gates.v || { echo "pnr-gates: top module not found in the netlist"; exit 1; }
	@{ echo +incdir+rtl; echo $(filter %_pkg.sv,$(RTL_PACKAGES)); \
	  for model in $(PNR_CELL_MODELS); do echo -v $$model; done; \
	  echo dv/gates/mkl1_fakeram_models.sv; echo $(PNR_GATES_DIR)/$(TOP)_gates.v; } | tr ' ' '\n' >$(PNR_GATES_DIR)/netlist.f
	@sed '/^endpackage/q' dv/tb/mkl1_tb_backdoor.sv >$(PNR_GATES_DIR)/mkl1_tb_backdoor_pkg.sv
	@{ cat $(PNR_GATES_DIR)/netlist.f; echo dv/gates/mkl1_top_gates.sv; \
	  grep -v -e '^-f rtl/' -e '^formal/' -e '^-f dv/cover/' $(TB_LIST) | \
	  sed 's#^dv/tb/mkl1_tb_backdoor.sv$$#$(PNR_GATES_DIR)/mkl1_tb_backdoor_pkg.sv dv/gates/mkl1_tb_backdoor_gates.sv#'; \
	} >$(PNR_GATES_DIR)/tb.f
	@grep -q mkl1_tb_backdoor_gates $(PNR_GATES_DIR)/tb.f || { echo "pnr-gates: the backdoor is not in $(TB_LIST)"; exit 1; }
	@status=0; \
	echo "  run  $(PNR_GATES_TEST) on the netlist"; \
	$(POPPY) sim --top $(TB_TOP) -f $(PNR_GATES_DIR)/tb.f -nospecify --seed $(PNR_GATES_SEED) \
	  +test=$(PNR_GATES_TEST) +seed=$(PNR_GATES_SEED) >$(PNR_GATES_DIR)/test.log 2>&1 || status=1; \
	if grep -qE '$(SIM_FAIL_poppy)' $(PNR_GATES_DIR)/test.log; then status=1; fi; \
	grep -E '^PASS test' $(PNR_GATES_DIR)/test.log || status=1; \
	if [ $$status -eq 0 ]; then echo "  pass  $(PNR_GATES_TEST) on the netlist"; \
	else echo "  FAIL  $(PNR_GATES_TEST) on the netlist ($(PNR_GATES_DIR)/test.log)"; fi; \
	echo "  run  reset from unknown state"; \
	reset=0; \
	$(POPPY) sim --top mkl1_gates_reset_tb -f $(PNR_GATES_DIR)/netlist.f dv/gates/mkl1_gates_reset_tb.sv \
	  -nospecify --seed $(PNR_GATES_SEED) >$(PNR_GATES_DIR)/reset.log 2>&1 || reset=1; \
	if grep -qE '$(SIM_FAIL_poppy)' $(PNR_GATES_DIR)/reset.log; then reset=1; fi; \
	grep -E '^gates-reset:' $(PNR_GATES_DIR)/reset.log || reset=1; \
	grep -q 'every control output known' $(PNR_GATES_DIR)/reset.log || reset=1; \
	if [ $$reset -eq 0 ]; then echo "  pass  reset from unknown state"; \
	else echo "  FAIL  reset from unknown state ($(PNR_GATES_DIR)/reset.log)"; status=1; fi; \
	exit $$status
