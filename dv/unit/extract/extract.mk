# unit test of rh_extract, included from the top Makefile

REPO ?= $(CURDIR)
VERILATOR ?= verilator

EXTRACT_TB_DIR := $(REPO)/dv/unit/extract
EXTRACT_BUILD := $(REPO)/build/extract

# random initial state, so nothing may rely on power-up values
EXTRACT_VFLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style
EXTRACT_RUN_FLAGS := +verilator+seed+11 +verilator+rand+reset+2

EXTRACT_RTL := $(REPO)/rtl/common/rh_pkg.sv $(REPO)/rtl/common/rh_ram_1r1w.sv \
  $(REPO)/rtl/common/rh_quiet_track.sv \
  $(REPO)/rtl/common/rh_fifo.sv $(REPO)/rtl/common/rh_fifo_ram.sv \
  $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/extract/rh_extract.f))

# lanes and longest key of each build
EXTRACT_CONFIGS := l2k8 l2k24 l2k40 l4k8 l4k24 l4k40 l8k8 l8k24 l8k40
extract_lanes = $(patsubst l%,%,$(word 1,$(subst k, ,$(1))))
extract_key = $(word 2,$(subst k, ,$(1)))

.PHONY: test-extract lint-extract elab-extract $(addprefix test-extract-,$(EXTRACT_CONFIGS))

test-extract: $(addprefix test-extract-,$(EXTRACT_CONFIGS))

define EXTRACT_RULES
$(EXTRACT_BUILD)/$(1)/tb_rh_extract: $(EXTRACT_RTL) $(EXTRACT_TB_DIR)/tb_rh_extract.sv
	mkdir -p $(EXTRACT_BUILD)/$(1)
	$(VERILATOR) $(EXTRACT_VFLAGS) --top-module tb_rh_extract -Mdir $(EXTRACT_BUILD)/$(1) \
	  -o tb_rh_extract -GLanes=$(call extract_lanes,$(1)) -GMaxKey=$(call extract_key,$(1)) \
	  $(EXTRACT_RTL) $(EXTRACT_TB_DIR)/tb_rh_extract.sv

test-extract-$(1): $(EXTRACT_BUILD)/$(1)/tb_rh_extract
	$(EXTRACT_BUILD)/$(1)/tb_rh_extract $(EXTRACT_RUN_FLAGS)
endef

$(foreach config,$(EXTRACT_CONFIGS),$(eval $(call EXTRACT_RULES,$(config))))

# lint and elaboration of the unit alone, through a wrapper with integer parameters
EXTRACT_LINT_FILES := rtl/common/rh_pkg.sv -f rtl/common/rh_common.f -f rtl/extract/rh_extract.f \
  dv/unit/extract/extract_lint_top.sv

lint-extract:
	@cd $(REPO) && for c in $(EXTRACT_CONFIGS); do \
	  p="-GLanes=$$(echo $$c | sed 's/l\([0-9]*\)k.*/\1/') -GMaxKey=$$(echo $$c | sed 's/.*k//')"; \
	  echo "lint extract $$c"; \
	  $(VERILATOR) --lint-only -Wall dv/unit/extract/extract_lint.vlt $(EXTRACT_LINT_FILES) \
	    --top-module extract_lint_top $$p || exit 1; \
	  slang -q $(EXTRACT_LINT_FILES) --top extract_lint_top $$p || exit 1; \
	done

# no latch, loop, undriven or multiply driven net
elab-extract:
	@mkdir -p $(EXTRACT_BUILD)/elab
	@cd $(REPO) && for c in l2k8 l4k40 l8k24; do \
	  p="-GLanes=$$(echo $$c | sed 's/l\([0-9]*\)k.*/\1/') -GMaxKey=$$(echo $$c | sed 's/.*k//')"; \
	  echo "yosys elab extract $$c"; \
	  yosys -q -l $(EXTRACT_BUILD)/elab/$$c.log -p "read_slang -D SYNTHESIS \
	    $(EXTRACT_LINT_FILES) --top extract_lint_top $$p; hierarchy -check -top extract_lint_top; \
	    proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert" || exit 1; \
	done
