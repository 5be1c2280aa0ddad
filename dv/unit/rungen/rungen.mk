# unit test of run generation, included from the top Makefile

REPO ?= $(CURDIR)
VERILATOR ?= verilator

RUNGEN_BUILD := $(REPO)/build/rungen
RUNGEN_TB := $(REPO)/dv/unit/rungen/tb_rh_rungen.sv
RUNGEN_RTL := $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/rungen/rh_rungen.f))
RUNGEN_LANES := 2 4 8

# random initial state, so nothing may rely on power-up values
RUNGEN_VFLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"
RUNGEN_RUN_FLAGS := +verilator+seed+11 +verilator+rand+reset+2

.PHONY: test-rungen lint-rungen $(addprefix test-rungen-lanes,$(RUNGEN_LANES))

test-rungen: $(addprefix test-rungen-lanes,$(RUNGEN_LANES))

define RUNGEN_TEST_RULES
$(RUNGEN_BUILD)/lanes$(1)/tb_rh_rungen: $(RUNGEN_RTL) $(RUNGEN_TB) $(REPO)/rtl/rungen/rh_rungen.f
	mkdir -p $(RUNGEN_BUILD)/lanes$(1)
	$(VERILATOR) $(RUNGEN_VFLAGS) -GTbLanes=$(1) --top-module tb_rh_rungen \
	  -Mdir $(RUNGEN_BUILD)/lanes$(1) -o tb_rh_rungen $(RUNGEN_RTL) $(RUNGEN_TB)

test-rungen-lanes$(1): $(RUNGEN_BUILD)/lanes$(1)/tb_rh_rungen
	$(RUNGEN_BUILD)/lanes$(1)/tb_rh_rungen $(RUNGEN_RUN_FLAGS)
endef

$(foreach lanes,$(RUNGEN_LANES),$(eval $(call RUNGEN_TEST_RULES,$(lanes))))
