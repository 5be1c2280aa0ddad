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
RUNGEN_KNOWN := $(REPO)/dv/unit/known_issues.txt

# rate targets at LANES 4, records per cycle between the first and the last run completion
RUNGEN_RATE_16 := 1.0
RUNGEN_RATE_32 := 0.80
RUNGEN_RATE_48 := 0.80

.PHONY: test-rungen lint-rungen $(addprefix test-rungen-lanes,$(RUNGEN_LANES))

test-rungen: $(addprefix test-rungen-lanes,$(RUNGEN_LANES))

define RUNGEN_TEST_RULES
$(RUNGEN_BUILD)/lanes$(1)/tb_rh_rungen: $(RUNGEN_RTL) $(RUNGEN_TB) $(REPO)/rtl/rungen/rh_rungen.f
	mkdir -p $(RUNGEN_BUILD)/lanes$(1)
	$(VERILATOR) $(RUNGEN_VFLAGS) -GTbLanes=$(1) --top-module tb_rh_rungen \
	  -Mdir $(RUNGEN_BUILD)/lanes$(1) -o tb_rh_rungen $(RUNGEN_RTL) $(RUNGEN_TB)

test-rungen-lanes$(1): $(RUNGEN_BUILD)/lanes$(1)/tb_rh_rungen
	@log=$(RUNGEN_BUILD)/lanes$(1)/test.log; \
	$(RUNGEN_BUILD)/lanes$(1)/tb_rh_rungen $(RUNGEN_RUN_FLAGS) > $$$$log 2>&1; status=$$$$?; \
	if [ $$$$status -eq 0 ] && grep -q '^PASS' $$$$log; then grep '^RATE' $$$$log; \
	  echo "PASS rungen lanes $(1)"; else cat $$$$log; echo "FAIL rungen lanes $(1)"; exit 1; fi
endef

$(foreach lanes,$(RUNGEN_LANES),$(eval $(call RUNGEN_TEST_RULES,$(lanes))))

# rates at LANES 4 against their targets; the second argument names the line in the log
define RUNGEN_RATE_RULE
test-rungen-rate-$(1): test-rungen-lanes4
	@log=$(RUNGEN_BUILD)/lanes4/test.log; \
	rate=$$$$(awk '/^RATE lanes 4 $(2) steady:/ {print $$$$(NF-3)}' $$$$log); \
	if [ -n "$$$$rate" ] && awk "BEGIN {exit !($$$$rate >= $(3))}"; then \
	  echo "PASS rungen_l4_rate_$(1): $$$$rate records per cycle (target $(3))"; \
	elif grep -q '^rungen_l4_rate_$(1) ' $(RUNGEN_KNOWN) 2>/dev/null; then \
	  echo "KNOWN-FAIL rungen_l4_rate_$(1): $$$${rate:-no figure} records per cycle (target $(3))"; \
	else echo "FAIL rungen_l4_rate_$(1): $$$${rate:-no figure} records per cycle (target $(3))"; exit 1; fi

test-rungen: test-rungen-rate-$(1)
.PHONY: test-rungen-rate-$(1)
endef

$(eval $(call RUNGEN_RATE_RULE,rec16,rec16,$(RUNGEN_RATE_16)))
$(eval $(call RUNGEN_RATE_RULE,rec32,rec32,$(RUNGEN_RATE_32)))
$(eval $(call RUNGEN_RATE_RULE,rec48,rec48,$(RUNGEN_RATE_48)))
$(eval $(call RUNGEN_RATE_RULE,rec32_runs16,rec32 runs16,$(RUNGEN_RATE_32)))
$(eval $(call RUNGEN_RATE_RULE,rec32_runs32,rec32 runs32,$(RUNGEN_RATE_32)))
$(eval $(call RUNGEN_RATE_RULE,rec48_runs16,rec48 runs16,$(RUNGEN_RATE_48)))
$(eval $(call RUNGEN_RATE_RULE,rec48_runs32,rec48 runs32,$(RUNGEN_RATE_48)))
