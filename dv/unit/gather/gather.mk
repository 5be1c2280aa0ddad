# unit test of gather, included from the top Makefile

REPO ?= $(CURDIR)
VERILATOR ?= verilator

GATHER_BUILD := $(REPO)/build/gather
GATHER_TB := $(REPO)/dv/unit/gather/tb_rh_gather.sv
GATHER_COMMON := $(addprefix $(REPO)/rtl/common/,rh_pkg.sv rh_fifo.sv rh_fifo_ram.sv rh_ram_1r1w.sv)
GATHER_RTL := $(GATHER_COMMON) $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/gather/rh_gather.f))
GATHER_LANES := 2 4 8

# one named seed for the random memory model and stimulus
GATHER_SEED_MAIN := 2027

# random initial state, so nothing may rely on power-up values
GATHER_VFLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique
GATHER_RUN_FLAGS := +verilator+seed+$(GATHER_SEED_MAIN) +verilator+rand+reset+2

.PHONY: test-gather lint-gather elab-gather $(addprefix test-gather-lanes,$(GATHER_LANES))

test-gather: $(addprefix test-gather-lanes,$(GATHER_LANES))

define GATHER_TEST_RULES
$(GATHER_BUILD)/lanes$(1)/tb_rh_gather: $(GATHER_RTL) $(GATHER_TB) $(REPO)/rtl/gather/rh_gather.f
	mkdir -p $(GATHER_BUILD)/lanes$(1)
	$(VERILATOR) $(GATHER_VFLAGS) -GTbLanes=$(1) --top-module tb_rh_gather \
	  -Mdir $(GATHER_BUILD)/lanes$(1) -o tb_rh_gather $(GATHER_RTL) $(GATHER_TB)

test-gather-lanes$(1): $(GATHER_BUILD)/lanes$(1)/tb_rh_gather
	$(GATHER_BUILD)/lanes$(1)/tb_rh_gather $(GATHER_RUN_FLAGS) | tee $(GATHER_BUILD)/lanes$(1)/run.log
	grep -q '^PASS tb_rh_gather' $(GATHER_BUILD)/lanes$(1)/run.log
endef

$(foreach lanes,$(GATHER_LANES),$(eval $(call GATHER_TEST_RULES,$(lanes))))

# the unit alone at every bus width
lint-gather:
	@for lanes in $(GATHER_LANES); do \
	  echo "gather lint: lanes $$lanes"; \
	  $(VERILATOR) --lint-only -Wall $(REPO)/dv/unit/gather/gather_lint.vlt $(GATHER_RTL) \
	    $(REPO)/dv/unit/gather/gather_lint_top.sv --top-module gather_lint_top \
	    -GLanes=$$lanes || exit 1; \
	  slang -q $(GATHER_RTL) $(REPO)/dv/unit/gather/gather_lint_top.sv \
	    --top gather_lint_top -GLanes=$$lanes || exit 1; \
	done

# no latch, loop, undriven or multiply driven net in the unit alone
elab-gather:
	@mkdir -p $(GATHER_BUILD)
	@for lanes in $(GATHER_LANES); do \
	  echo "gather elab: lanes $$lanes"; \
	  yosys -q -l $(GATHER_BUILD)/elab_lanes$$lanes.log -p "read_slang -D SYNTHESIS \
	    $(GATHER_RTL) $(REPO)/dv/unit/gather/gather_lint_top.sv --top gather_lint_top \
	    -GLanes=$$lanes; hierarchy -check -top gather_lint_top; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert" \
	    || exit 1; \
	done
