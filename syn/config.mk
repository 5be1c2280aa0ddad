# ORFS design configuration; RH_* variables come from syn/syn.mk
export PLATFORM = asap7
export DESIGN_NAME = $(RH_TOP)
export DESIGN_NICKNAME = $(RH_NICK)
export VERILOG_FILES = $(RH_FILES)
export VERILOG_INCLUDE_DIRS = $(RH_REPO)/rtl/common
export VERILOG_DEFINES = -DRH_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(RH_PARAMS)
export SDC_FILE = $(RH_REPO)/syn/constraints.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(RH_REPO)/syn/cts_repair.tcl
export HOLD_SLACK_MARGIN = 20

export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.55
export NUM_CORES ?= 2
