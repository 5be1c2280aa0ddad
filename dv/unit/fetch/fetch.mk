REPO ?= $(CURDIR)

FETCH_BUILD := $(REPO)/build/fetch
FETCH_DV := $(REPO)/dv/unit/fetch
FETCH_VERILATOR ?= verilator
# the testbenches build with -O0 C++ to keep compile time down; lint runs separately with -Wall
FETCH_SIM_FLAGS := --binary --timing --assert -Wno-lint -Wno-style -j 2 -I$(FETCH_DV) \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

FETCH_RTL := $(shell sed 's|^|$(REPO)/|' $(REPO)/rtl/fetch/rh_fetch.f)
# the register files on their models, with the read data lost in every cycle without a read
FETCH_MACRO_RTL := $(FETCH_RTL) $(sort $(wildcard $(REPO)/syn/models/fakeregfile_*.sv)) \
  $(FETCH_DV)/tb_icg_model.sv
WRITE_F := $(shell sed 's|^|$(REPO)/|' $(REPO)/rtl/write/rh_write.f)
WRITE_RTL := $(WRITE_F) \
  $(filter-out $(WRITE_F),$(shell sed 's|^|$(REPO)/|' $(REPO)/rtl/check/rh_check.f))

# name, top, sources, parameters
FETCH_TESTS := \
  fetch_f8_l2_random:tb_rh_fetch:FETCH:-GFanIn=8,-GLanes=2,-GScenario=0,-GSeed=11 \
  fetch_f16_l4_random:tb_rh_fetch:FETCH:-GFanIn=16,-GLanes=4,-GScenario=0,-GSeed=12 \
  fetch_f8_l8_random:tb_rh_fetch:FETCH:-GFanIn=8,-GLanes=8,-GScenario=0,-GSeed=13 \
  fetch_f32_l4_small_run:tb_rh_fetch:FETCH:-GFanIn=32,-GLanes=4,-GScenario=1,-GSeed=14 \
  fetch_f64_l8_small_run:tb_rh_fetch:FETCH:-GFanIn=64,-GLanes=8,-GScenario=1,-GSeed=15 \
  fetch_f8_l4_bus_error:tb_rh_fetch:FETCH:-GFanIn=8,-GLanes=4,-GScenario=2,-GSeed=16 \
  fetch_f8_l4_bus_error_head:tb_rh_fetch:FETCH:-GFanIn=8,-GLanes=4,-GScenario=9,-GSeed=35 \
  fetch_f8_l4_kill:tb_rh_fetch:FETCH:-GFanIn=8,-GLanes=4,-GScenario=3,-GSeed=17 \
  fetch_f8_l4_kill_behind:tb_rh_fetch:FETCH:-GFanIn=8,-GLanes=4,-GScenario=4,-GSeed=18 \
  fetch_f16_l2_kill_behind:tb_rh_fetch:FETCH:-GFanIn=16,-GLanes=2,-GScenario=4,-GSeed=19 \
  fetch_f8_l4_kill_held:tb_rh_fetch:FETCH:-GFanIn=8,-GLanes=4,-GScenario=8,-GSeed=20 \
  fetch_f16_l2_kill_held:tb_rh_fetch:FETCH:-GFanIn=16,-GLanes=2,-GScenario=8,-GSeed=21 \
  fetch_f8_l2_granule_map:tb_rh_fetch:FETCH:-GFanIn=8,-GLanes=2,-GScenario=5,-GSeed=31 \
  fetch_f8_l4_granule_map:tb_rh_fetch:FETCH:-GFanIn=8,-GLanes=4,-GScenario=5,-GSeed=32 \
  fetch_f8_l4_port_priority:tb_rh_fetch:FETCH:-GFanIn=8,-GLanes=4,-GScenario=6,-GSeed=33 \
  fetch_f8_l4_grant_cases:tb_rh_fetch:FETCH:-GFanIn=8,-GLanes=4,-GScenario=7,-GSeed=34 \
  granule_port_l8:tb_rh_fetch_granule_port:FETCH:-GSeed=51 \
  fetch_f8_l2_macro_read:tb_rh_fetch:FETCH_MACRO:-GFanIn=8,-GLanes=2,-GScenario=0,-GSeed=41,+define+RH_ASAP7_MACROS,+define+RH_MACRO_READ_LOST \
  fetch_f8_l4_macro_read:tb_rh_fetch:FETCH_MACRO:-GFanIn=8,-GLanes=4,-GScenario=0,-GSeed=42,+define+RH_ASAP7_MACROS,+define+RH_MACRO_READ_LOST \
  sched_n8:tb_rh_fetch_sched:FETCH:-GLeaves=8 \
  sched_n32:tb_rh_fetch_sched:FETCH:-GLeaves=32 \
  sched_n64:tb_rh_fetch_sched:FETCH:-GLeaves=64

WRITE_TESTS := \
  write_l2:tb_rh_write:WRITE:-GLanes=2,-GSeed=21 \
  write_l4:tb_rh_write:WRITE:-GLanes=4,-GSeed=22 \
  write_l8:tb_rh_write:WRITE:-GLanes=8,-GSeed=23 \
  check_l2:tb_rh_check:WRITE:-GLanes=2 \
  check_l4:tb_rh_check:WRITE:-GLanes=4 \
  check_l8:tb_rh_check:WRITE:-GLanes=8

fetch_name = $(word 1,$(subst :, ,$(1)))
fetch_top = $(word 2,$(subst :, ,$(1)))
fetch_src = $($(word 3,$(subst :, ,$(1)))_RTL)
fetch_params = $(subst $(comma), ,$(word 4,$(subst :, ,$(1))))
comma := ,

define FETCH_TEST_RULE
$(FETCH_BUILD)/$(call fetch_name,$(1))/tb: $(call fetch_src,$(1)) $(FETCH_DV)/$(call fetch_top,$(1)).sv \
  $(FETCH_DV)/tb_kill_sweep.svh
	@mkdir -p $$(@D)
	$(FETCH_VERILATOR) $(FETCH_SIM_FLAGS) $(call fetch_params,$(1)) --top-module $(call fetch_top,$(1)) \
	  -Mdir $$(@D) -o tb $(call fetch_src,$(1)) $(FETCH_DV)/$(call fetch_top,$(1)).sv > $$(@D)/build.log 2>&1 \
	  || (tail -20 $$(@D)/build.log; exit 1)

fetch-run-$(call fetch_name,$(1)): $(FETCH_BUILD)/$(call fetch_name,$(1))/tb
	@cd $(FETCH_BUILD)/$(call fetch_name,$(1)) && ./tb > run.log 2>&1; status=$$$$?; \
	  grep -E "PASS|FAIL|Error|Fatal" run.log | head -20; \
	  test $$$$status -eq 0 && grep -q "^PASS" run.log || (echo "FAIL $(call fetch_name,$(1))"; exit 1)
.PHONY: fetch-run-$(call fetch_name,$(1))
endef

$(foreach t,$(FETCH_TESTS) $(WRITE_TESTS),$(eval $(call FETCH_TEST_RULE,$(t))))

test-fetch: $(foreach t,$(FETCH_TESTS),fetch-run-$(call fetch_name,$(t)))
test-write: $(foreach t,$(WRITE_TESTS),fetch-run-$(call fetch_name,$(t)))

.PHONY: test-fetch test-write

# lint: verilator -Wall and slang at the default configuration, yosys proc must infer no latch
FETCH_UNITS := fetch write check

lint-fetch:
	@mkdir -p $(FETCH_BUILD)/lint
	@set -e; for u in $(FETCH_UNITS); do \
	  echo "lint rh_$$u"; \
	  (cd $(REPO) && $(FETCH_VERILATOR) --lint-only -Wall $(FETCH_DV)/lint.vlt -f rtl/$$u/rh_$$u.f --top-module rh_$$u); \
	  (cd $(REPO) && slang -q -f rtl/$$u/rh_$$u.f --top rh_$$u); \
	  (cd $(REPO) && yosys -q -l $(FETCH_BUILD)/lint/yosys_$$u.log \
	    -p "read_slang -DSYNTHESIS -f rtl/$$u/rh_$$u.f --top rh_$$u; proc; check -assert" > /dev/null); \
	  if grep -q "Latch inferred" $(FETCH_BUILD)/lint/yosys_$$u.log; then \
	    grep "Latch inferred" $(FETCH_BUILD)/lint/yosys_$$u.log; exit 1; fi; \
	done

.PHONY: lint-fetch
