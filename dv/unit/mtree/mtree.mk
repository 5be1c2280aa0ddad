# merge tree and tiebreak unit tests, included from the top Makefile

REPO ?= $(CURDIR)
VERILATOR ?= verilator

MTREE_BUILD := $(REPO)/build/mtree
MTREE_TB := $(REPO)/dv/unit/mtree/tb_rh_mtree.sv
MTREE_SRC := $(shell cat $(REPO)/rtl/mtree/rh_mtree.f $(REPO)/rtl/tiebreak/rh_tiebreak.f | \
  awk '!seen[$$0]++' | sed 's|^|$(REPO)/|')
MTREE_KNOWN := $(REPO)/dv/unit/known_issues.txt

# Verilator writes the code of each node once per instance, because the copies differ in their
# temporaries and never merge, so every unrolled loop and every wide operation it spells out word
# by word is repeated once per node. Loops of more than 100 statements therefore stay loops and
# wide operations stay library calls, which cuts the C++ of a LANES 8 node to about a quarter.
MTREE_SIZE_FLAGS := -fno-expand --unroll-stmts 100

# random initial state, so nothing may rely on power-up values
MTREE_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" $(MTREE_SIZE_FLAGS)

# fan-in and lane count of each build; the 32-way and 64-way builds have targets of their own
# outside test-mtree, and the 32-way tree also runs in the top-level tests
MTREE_CONFIGS := f2l4 f8l2 f8l4 f8l8
MTREE_CONFIGS_ALL := $(MTREE_CONFIGS) f32l4 f64l8
f2l4_PARAMS := -GFanIn=2 -GLanes=4
f8l2_PARAMS := -GFanIn=8 -GLanes=2
f8l4_PARAMS := -GFanIn=8 -GLanes=4
f8l8_PARAMS := -GFanIn=8 -GLanes=8
f32l4_PARAMS := -GFanIn=32 -GLanes=4
f64l8_PARAMS := -GFanIn=64 -GLanes=8

# Verilator puts the C++ of a model into as many files as it has build jobs, so the two wide
# builds split it into small functions and group those into more files, to keep gcc's memory and
# time per file small.
MTREE_SPLIT := --output-split 4000 --output-split-cfuncs 400 --output-groups 64
f32l4_BUILD := $(MTREE_SPLIT)
f64l8_BUILD := $(MTREE_SPLIT)

# named seeds
MTREE_SEED_first := 1
MTREE_SEED_second := 2
MTREE_SEED_third := 3
MTREE_SEEDS := first second third

# rate targets, records per cycle at the root
MTREE_RATE_SHORT := 3.6
MTREE_RATE_TIED := 1.0

.PHONY: test-mtree

define MTREE_CONFIG_RULES
$(MTREE_BUILD)/$(1)/tb_rh_mtree: $(MTREE_SRC) $(MTREE_TB)
	mkdir -p $(MTREE_BUILD)/$(1)
	$(VERILATOR) $(MTREE_VFLAGS) $($(1)_PARAMS) $($(1)_BUILD) --top-module tb_rh_mtree -Mdir $(MTREE_BUILD)/$(1) \
	  -o tb_rh_mtree $(MTREE_SRC) $(MTREE_TB) > $(MTREE_BUILD)/$(1)/build.log 2>&1 || \
	  (cat $(MTREE_BUILD)/$(1)/build.log; exit 1)

test-mtree-$(1): $(MTREE_BUILD)/$(1)/tb_rh_mtree
	@for seed in $(MTREE_SEEDS); do \
	  for engine in model rtl; do \
	    flag=$$$$( [ $$$$engine = rtl ] && echo +rtl_engine ); \
	    log=$(MTREE_BUILD)/$(1)/mixed_$$$${engine}_$$$$seed.log; \
	    case $$$$seed in first) s=$(MTREE_SEED_first);; second) s=$(MTREE_SEED_second);; \
	      third) s=$(MTREE_SEED_third);; esac; \
	    $(MTREE_BUILD)/$(1)/tb_rh_mtree +scenario=mixed $$$$flag +verilator+seed+$$$$s > $$$$log 2>&1; \
	    if grep -q '^PASS' $$$$log; then echo "PASS mtree $(1) mixed $$$$engine $$$$seed"; \
	    elif grep -q "^mtree_$(1)_mixed_$$$${engine}_$$$$seed " $(MTREE_KNOWN) 2>/dev/null; then \
	      echo "KNOWN-FAIL mtree $(1) mixed $$$$engine $$$$seed"; \
	    else cat $$$$log; echo "FAIL mtree $(1) mixed $$$$engine $$$$seed"; exit 1; fi; \
	  done; \
	done
	@for run in "kill_timing +rtl_engine" "kill_queued" "kill_queued +rtl_engine" "review" "review +rtl_engine" "mixed +latency_max=60" \
	  "mixed +rtl_engine +stalls=70" "word_port +rtl_engine +free_banks" "word_port +rtl_engine" \
	  "kill_lower_slots" "kill_write_drop" "kill_later_group"; do \
	  name=$$$$(echo $$$$run | tr ' +=' '___'); \
	  log=$(MTREE_BUILD)/$(1)/$$$$name.log; \
	  $(MTREE_BUILD)/$(1)/tb_rh_mtree +scenario=$$$$run +verilator+seed+$(MTREE_SEED_first) > $$$$log 2>&1; \
	  if grep -q '^PASS' $$$$log; then echo "PASS mtree $(1) $$$$run"; \
	  elif grep -q "^mtree_$(1)_$$$$name " $(MTREE_KNOWN) 2>/dev/null; then \
	    echo "KNOWN-FAIL mtree $(1) $$$$run"; \
	  else cat $$$$log; echo "FAIL mtree $(1) $$$$run"; exit 1; fi; \
	done
endef

$(foreach c,$(MTREE_CONFIGS_ALL),$(eval $(call MTREE_CONFIG_RULES,$(c))))

test-mtree: $(addprefix test-mtree-,$(MTREE_CONFIGS))

# the 32-way build alone
.PHONY: test-mtree-wide
test-mtree-wide: test-mtree-f32l4

# root rate with leaves that always have data and a root that is never stalled
define MTREE_RATE_RULE
test-mtree-rate-$(1): $(MTREE_BUILD)/f8l4/tb_rh_mtree
	@log=$(MTREE_BUILD)/f8l4/rate_$(1).log; \
	$(MTREE_BUILD)/f8l4/tb_rh_mtree +scenario=rate_$(1) $(2) +gaps=0 +stalls=0 \
	  +verilator+seed+$(MTREE_SEED_first) > $$$$log 2>&1; \
	rate=$$$$(awk '/records per cycle/ {print $$$$(NF-3)}' $$$$log); \
	losses=$$$$(grep -E '^(word losses|root round trip)' $$$$log); \
	if [ $$$$(echo "$$$$losses" | grep -c '^word losses') -ne 8 ]; then \
	  cat $$$$log; echo "FAIL mtree_f8l4_rate_$(1): no word-read loss counts"; exit 1; fi; \
	if grep -q '^PASS' $$$$log && [ -n "$$$$rate" ] && awk "BEGIN {exit !($$$$rate >= $(3))}"; then \
	  echo "PASS mtree_f8l4_rate_$(1): $$$$rate records per cycle (target $(3))"; \
	elif grep -q '^mtree_f8l4_rate_$(1) ' $(MTREE_KNOWN) 2>/dev/null; then \
	  echo "KNOWN-FAIL mtree_f8l4_rate_$(1): $$$${rate:-no figure} records per cycle (target $(3))"; \
	else cat $$$$log; echo "FAIL mtree_f8l4_rate_$(1): $$$${rate:-no figure} (target $(3))"; exit 1; fi; \
	echo "$$$$losses" | sed 's/^/  /'

test-mtree: test-mtree-rate-$(1)
endef

$(eval $(call MTREE_RATE_RULE,short,,$(MTREE_RATE_SHORT)))
$(eval $(call MTREE_RATE_RULE,tied,+rtl_engine,$(MTREE_RATE_TIED)))

# every prefix tied, 48-byte records and one run holding the smallest keys at 64/8, against the
# 4 KiB stream buffer that the leaf driver models; the case simulates for about 25 minutes, so it
# is left out of test-mtree
.PHONY: test-mtree-bound
test-mtree-bound: $(MTREE_BUILD)/f64l8/tb_rh_mtree
	@log=$(MTREE_BUILD)/f64l8/buffer_bound.log; \
	$(MTREE_BUILD)/f64l8/tb_rh_mtree +scenario=buffer_bound +rtl_engine \
	  +verilator+seed+$(MTREE_SEED_first) > $$log 2>&1; \
	if grep -q '^PASS' $$log; then echo "PASS mtree_f64l8_buffer_bound"; \
	else cat $$log; echo "FAIL mtree_f64l8_buffer_bound"; exit 1; fi


# the same tied rate with 40-byte keys, a figure without a target
.PHONY: test-mtree-rate-tied-long
test-mtree-rate-tied-long: $(MTREE_BUILD)/f8l4/tb_rh_mtree
	@log=$(MTREE_BUILD)/f8l4/rate_tied_long.log; \
	$(MTREE_BUILD)/f8l4/tb_rh_mtree +scenario=rate_tied_long +rtl_engine +gaps=0 +stalls=0 \
	  +verilator+seed+$(MTREE_SEED_first) > $$log 2>&1; \
	rate=$$(awk '/records per cycle/ {print $$(NF-3)}' $$log); \
	losses=$$(grep -E '^(word losses|root round trip)' $$log); \
	if grep -q '^PASS' $$log && [ -n "$$rate" ] && [ $$(echo "$$losses" | grep -c '^word losses') -eq 8 ]; then \
	  echo "FIGURE mtree_f8l4_rate_tied_long: $$rate records per cycle"; \
	  echo "$$losses" | sed 's/^/  /'; \
	else cat $$log; echo "FAIL mtree_f8l4_rate_tied_long"; exit 1; fi

test-mtree: test-mtree-rate-tied-long
