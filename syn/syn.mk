# Synthesis of the full or minimal build at the ASAP7 slow corner. Arrays above 4,096
# bits map to the platform's SRAM macros, timed from their Liberty files.

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SYN_CELL_LIBS = $(sort $(wildcard $(SYN_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*))
SYN_MACRO_LIBS = $(SYN_LIB_DIR)/fakeram_256x64.lib $(SYN_LIB_DIR)/fakeram7_256x32.lib

# The same cells as the layout flow leaves out on this platform
SYN_DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# SYN_BUILD=minimal synthesizes the minimal build into its own folder
SYN_BUILD ?= full
SYN_OUT_DIR = $(BUILD_DIR)/syn$(if $(filter-out full,$(SYN_BUILD)),-$(SYN_BUILD))

synth: export SYN_TOP = $(TOP)
synth: export SYN_PARAMS = $(BUILD_PARAMS_$(SYN_BUILD))
synth: export SYN_FILE_LIST = $(RTL_LIST)
synth: export SYN_SDC = syn/mkl1.sdc
synth: export SYN_DIR = $(SYN_OUT_DIR)
synth: export SYN_DEFINES = MKL1_SRAM_MACROS=1
synth: export SYN_LIBS = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)
synth: export SYN_DONT_USE = $(SYN_DONT_USE_CELLS)

synth:
	@test -n "$(SYN_CELL_LIBS)" || { echo "synth: no slow-corner Liberty files in $(SYN_LIB_DIR)"; exit 1; }
	@test -f rtl/$(TOP).sv || { echo "synth: rtl/$(TOP).sv does not exist yet"; exit 1; }
	@mkdir -p $(SYN_OUT_DIR)
	$(synth_run)

# AREA BY UNIT
# The synthesis step of make pnr keeps every unit as a module, so its cell
# report gives each unit's own cells, flops and area. SYN_AREA_RST=1 prints
# the table in the form of the architecture notes.
.PHONY: synth-area

synth-area: pnr-synth
	@$(unit_area_run) $(if $(SYN_AREA_RST),--rst)
