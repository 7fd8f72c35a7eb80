# Layout of the full build of mkl1_top on ASAP7 with the stock flow. The
# netlist comes from the synthesis step of make pnr, which passes it in
# SYNTH_NETLIST_FILES. PNR_HOME is this folder.

export PLATFORM = asap7
export DESIGN_NAME = mkl1_top
export DESIGN_NICKNAME = mkl1

export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PNR_HOME)/mkl1.sdc

# HIERARCHY
# The units stay modules, with the ports of the RTL, through synthesis and
# layout. The routed netlist is then proved equal to the RTL one unit at a
# time, because the flat block of over 250,000 cells is too large for one
# proof. Smaller modules (FIFOs, link endpoints, the RAM wrapper, the reset
# synchronizer) are flattened into the unit that holds them.
export SYNTH_HIERARCHICAL = 1
export OPENROAD_HIERARCHICAL = 1
export SYNTH_KEEP_MODULES = \
  mkl1_pipe mkl1_pipe_arb mkl1_pipe_s2 mkl1_pipe_capture mkl1_pipe_rmw \
  mkl1_tag_array mkl1_data_array mkl1_line_state \
  mkl1_store_buffer mkl1_miss_queue mkl1_mshr mkl1_thread_ctrl \
  mkl1_coherence mkl1_coh_links mkl1_fill_evict mkl1_snoop_table \
  mkl1_atomics mkl1_replace mkl1_reconfig mkl1_err_status mkl1_apb_regs \
  mkl1_prefetch

# SRAM MACROS
# The data banks are 256 x 64 macros, with a narrower macro for the check
# bits. The macros have one Liberty file, used at both corners.
PNR_MACROS = fakeram_256x64 fakeram7_256x32 fakeram7_256x34
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# Setup and hold are repaired and reported at the slow and the fast corner.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The macros take about a third of the cell area. A low utilization leaves
# room for the tag flops and the routing around the macro columns.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# REPAIR
# A small hold margin covers the difference between the estimate after
# global routing and the routed wires. Setup repair works on the worst 5% of
# the failing endpoints at each step, which bounds its run time on this
# block. The worst slack, which sign-off judges, is always among them.
export HOLD_SLACK_MARGIN = 10
export TNS_END_PERCENT = 5
