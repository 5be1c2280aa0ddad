REPO := $(CURDIR)
BUILD := $(REPO)/build
RTL_F := rtl/rh_top.f
TOP := rh_top_flat
PYTHON ?= python3
VERILATOR ?= verilator
NPROC ?= $(shell nproc 2>/dev/null || echo 2)
JOBS ?= $(shell n=$(NPROC); echo $$(( n >= 8 ? n / 4 : 1 )))

# shipped builds
BUILDS := default small
PARAMS_default := -GFanIn=32 -GLanes=4 -GMaxKey=40
PARAMS_small := -GFanIn=8 -GLanes=2 -GMaxKey=24

RTL_SRC := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')

.PHONY: all ci lint lint-verilator lint-slang format-check sw-check elab test test-units clean
all: lint test elab

# what CI runs on every landing
ci: lint elab test formal mutants coverage

# unit testbenches, then the top-level tests at both shipped builds
UNIT_TESTS := test-common test-host test-jobseq test-extract test-rungen test-fetch test-write \
  test-mtree test-gather
test-units: $(UNIT_TESTS)
test: test-units test-top measure

-include $(wildcard dv/unit/*/*.mk)
-include dv/top.mk
-include dv/coverage.mk
-include formal/formal.mk
-include dv/mutants/mutants.mk
-include syn/syn.mk

lint: lint-verilator lint-slang format-check sw-check

lint-verilator:
	@for b in $(BUILDS); do \
	  case $$b in default) p="$(PARAMS_default)";; small) p="$(PARAMS_small)";; esac; \
	  echo "verilator lint: $$b"; \
	  $(VERILATOR) --lint-only -Wall -f $(RTL_F) rtl/lint/verilator.vlt --top-module $(TOP) $$p || exit 1; \
	done

lint-slang:
	@for b in $(BUILDS); do \
	  case $$b in default) p="$(PARAMS_default)";; small) p="$(PARAMS_small)";; esac; \
	  echo "slang: $$b"; \
	  slang -q -f $(RTL_F) --top $(TOP) $$p || exit 1; \
	done

format-check:
	@files=$$(find rtl dv -name '*.sv'); \
	bad=0; for f in $$files; do \
	  verible-verilog-format --verify=true $$f >/dev/null 2>&1 || { echo "not formatted: $$f"; bad=1; }; \
	done; exit $$bad

sw-check:
	@mkdir -p $(BUILD)/sw
	gcc -std=c11 -Wall -Wextra -Werror -fsyntax-only -x c sw/rh_regs.h

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "yosys elab: $*"
	@case $* in small) flat=1;; *) flat=0;; esac; \
	RH_ELAB_PARAMS="$(PARAMS_$*)" RH_ELAB_TOP=$(TOP) RH_RTL_F=$(RTL_F) RH_ELAB_FLATTEN=$$flat \
	  yosys -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl

clean:
	rm -rf $(BUILD)
