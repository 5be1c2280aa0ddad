# ORFS design configuration; RH_* variables come from syn/syn.mk
export PLATFORM = asap7
export DESIGN_NAME = $(RH_TOP)
export DESIGN_NICKNAME = $(RH_NICK)
export VERILOG_FILES = $(RH_FILES)
export VERILOG_INCLUDE_DIRS = $(RH_REPO)/rtl/common
export VERILOG_DEFINES = -DRH_ASAP7_MACROS
# a unit at a reduced size takes its configuration struct from RH_CFG (FAN_IN LANES MAX_KEY)
rh_cfg_pattern = '{fan_in:$(word 1,$(RH_CFG)),lanes:$(word 2,$(RH_CFG)),max_key:$(word 3,$(RH_CFG))}
export VERILOG_TOP_PARAMS = $(RH_PARAMS) $(if $(RH_CFG),Cfg $(rh_cfg_pattern))
export SDC_FILE = $(RH_REPO)/syn/constraints.sdc
export RH_REPO
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# every macro that rh_ram_1r1w and rh_ram_1p can pick
RH_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
  fakeram7_64x256 fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 fakeram_512x8 fakeram_32x46 \
  fakeram7_64x28 fakeram7_64x25 fakeram_64x22 fakeram7_64x21 fakeram_64x20
export ADDITIONAL_LEFS = $(foreach macro,$(RH_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=
# pins on two layers each way and one track apart, because a unit run has up to 9,000 ports
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PRE_IO_PLACEMENT_TCL = $(RH_REPO)/syn/io_pins.tcl

export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(RH_REPO)/syn/cts_repair.tcl
export HOLD_SLACK_MARGIN = 40

export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.55
export NUM_CORES ?= 2
