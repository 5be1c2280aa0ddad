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

# Verilator builds go through ccache where it is installed. Every build compiles the same run-time
# library, and the mutant copies recompile most of a unit testbench. The cache sits in the build
# folder, and the mutant copies inherit its path.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(BUILD)/ccache
endif

RTL_SRC := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')

.PHONY: all ci regress test-units-all lint lint-verilator lint-slang format-check sw-check elab test test-units clean
all: lint test elab

# What CI runs on every landing. The top-level builds come first, because their cases are the
# longest chain of the run, and coverage reads the data of their test-top cases.
ci: tb-build lint elab test formal mutants coverage

# the longer runs, outside CI
regress: test-units-all test-random test-top-regress coverage-regress test-range test-mtree-wide \
  test-mtree-bound measure-seeds

# Unit testbenches. CI builds each unit at the shipped lane counts and at one end of its range,
# and make regress builds the rest of every unit's configurations.
UNIT_TESTS := test-common test-host test-jobseq test-extract test-rungen test-fetch test-write \
  test-mtree test-gather
UNIT_TESTS_CI := test-common \
  host-mux-2 host-regs-2 host-mux-4 host-regs-4 \
  test-jobseq-fan8 test-jobseq-lanes8 \
  test-extract-l2k8 test-extract-l2k24 test-extract-l4k40 test-extract-l8k8 \
  test-gather-lanes2 test-gather-lanes4 \
  test-rungen-lanes2 test-rungen-rate-rec16 test-rungen-rate-rec32 test-rungen-rate-rec48 \
  test-rungen-rate-rec32_runs16 test-rungen-rate-rec32_runs32 test-rungen-rate-rec48_runs16 \
  test-rungen-rate-rec48_runs32 \
  fetch-run-fetch_f8_l2_random fetch-run-fetch_f32_l4_small_run fetch-run-fetch_f8_l4_bus_error \
  fetch-run-fetch_f8_l4_bus_error_head fetch-run-fetch_f8_l4_kill fetch-run-sched_n32 fetch-run-fetch_f8_l4_granule_map \
  fetch-run-fetch_f8_l2_granule_map fetch-run-fetch_f8_l4_port_priority \
  fetch-run-fetch_f8_l4_grant_cases fetch-run-granule_port_l8 \
  fetch-run-write_l2 fetch-run-write_l4 fetch-run-check_l2 fetch-run-check_l4 \
  test-mtree-f2l4 test-mtree-f8l2 test-mtree-f8l4 test-mtree-rate-short test-mtree-rate-tied \
  test-mtree-rate-tied-long
test-units: $(UNIT_TESTS_CI)
test-units-all: $(UNIT_TESTS)
test: test-top measure test-units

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
