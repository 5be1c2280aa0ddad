# unit tests of the common library, included from the top Makefile

REPO ?= $(CURDIR)
VERILATOR ?= verilator

COMMON_RTL_DIR := $(REPO)/rtl/common
COMMON_TB_DIR := $(REPO)/dv/unit/common
COMMON_BUILD := $(REPO)/build/common

# random initial state, so nothing may rely on power-up values
COMMON_VFLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique
COMMON_RUN_FLAGS := +verilator+seed+7 +verilator+rand+reset+2

COMMON_TESTS := tb_rh_fifo tb_rh_skid tb_rh_rr_arb tb_rh_ram

tb_rh_fifo_RTL := rh_pkg.sv rh_ram_1r1w.sv rh_fifo.sv rh_fifo_ram.sv
tb_rh_skid_RTL := rh_pkg.sv rh_skid.sv
tb_rh_rr_arb_RTL := rh_pkg.sv rh_rr_arb.sv
tb_rh_ram_RTL := rh_pkg.sv rh_ram_1r1w.sv rh_ram_1p.sv

# the wrappers on the macro models, as synthesis builds them
tb_rh_ram_FLAGS := +define+RH_ASAP7_MACROS
tb_rh_ram_EXTRA := $(sort $(wildcard $(REPO)/syn/models/*.sv))

.PHONY: test-common $(addprefix test-common-,$(COMMON_TESTS))

test-common: $(addprefix test-common-,$(COMMON_TESTS))

define COMMON_TEST_RULES
$(COMMON_BUILD)/$(1)/$(1): $(addprefix $(COMMON_RTL_DIR)/,$($(1)_RTL)) $($(1)_EXTRA) $(COMMON_TB_DIR)/$(1).sv
	mkdir -p $(COMMON_BUILD)/$(1)
	$(VERILATOR) $(COMMON_VFLAGS) $($(1)_FLAGS) --top-module $(1) -Mdir $(COMMON_BUILD)/$(1) -o $(1) $$^

test-common-$(1): $(COMMON_BUILD)/$(1)/$(1)
	$(COMMON_BUILD)/$(1)/$(1) $(COMMON_RUN_FLAGS)
endef

$(foreach test,$(COMMON_TESTS),$(eval $(call COMMON_TEST_RULES,$(test))))
