REPO ?= $(CURDIR)
RTL_F ?= rtl/rh_top.f
BUILD ?= $(REPO)/build
VERILATOR ?= verilator
PYTHON ?= python3
NPROC ?= $(shell nproc 2>/dev/null || echo 2)
# a quarter of the cores per target, because CI runs several targets at once
TOP_JOBS ?= $(shell n=$(NPROC); echo $$(( n >= 8 ? n / 4 : 1 )))
TB_BUILD_JOBS ?= $(TOP_JOBS)
# the generated model is large, and -O0 keeps its compile time within the test budget
TB_OPT ?= -O0

TB_CFG_default := 32 4 40
TB_CFG_small := 8 2 24
TOP_CFGS ?= default small

# builds that reach both ends of every configuration range
TB_CFG_wide := 64 8 40
TB_CFG_shortkey := 16 8 8
TB_CFG_narrow := 64 2 16
RANGE_CFGS ?= wide shortkey narrow
RANDOM_CFGS ?= small default

TB_SRC := \
  dv/tb/rh_tb_pkg.sv \
  dv/tb/rh_tb_if.sv \
  dv/tb/rh_host_model.sv \
  dv/tb/rh_axi_mem_model.sv \
  dv/tb/rh_port_monitor.sv \
  dv/tb/rh_tb_timeline.sv \
  dv/tb/tb_top.sv

# warnings are the lint target's job, this build only has to run
TB_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT \
  --x-assign unique --x-initial unique -j $(TB_BUILD_JOBS) --build-jobs $(TB_BUILD_JOBS) -CFLAGS $(TB_OPT) \
  +incdir+rtl/common --top-module tb_top

tb_defines = +define+RH_FAN_IN=$(word 1,$(TB_CFG_$(1))) +define+RH_LANES=$(word 2,$(TB_CFG_$(1))) \
  +define+RH_MAX_KEY=$(word 3,$(TB_CFG_$(1)))

.PHONY: test-top test-range test-random test-top-regress measure tb-build

tb-build: $(addprefix tb-build-,$(TOP_CFGS))

# The shipped builds are compiled once, with coverage, and serve test-top, coverage and measure.
# The per-cycle code is compiled at -O1, because at the small build the cases then ran about four
# times faster than at -O0, although the build cost about three times as much, and gcc -O2 ran for
# more than 25 minutes on one generated file. The level goes through OPT_FAST and OPT_GLOBAL, so
# -g0 stands in for the -O0 of TB_OPT, which would otherwise win.
TOP_OPT ?= -O1
TOP_OPT_default ?= $(TOP_OPT)
TOP_OPT_small ?= $(TOP_OPT)
TOP_GROUPS ?= 24
# Loops of more than 100 statements stay loops, and the model is cut into functions of at most
# 400 statements, because gcc spent most of the build on a few generated functions of tens of
# thousands of lines. Wide operations are still expanded, because with -fno-expand the cases
# took about twice the CPU time.
TOP_SIZE_FLAGS ?= --unroll-stmts 100 --output-split 4000 --output-split-cfuncs 400
TOP_COV_SRC := dv/tb/rh_tb_cover.sv
# command put in front of the build of one configuration (TOP_BUILD_PREFIX_default), for example
# one that waits for free memory
top_flags = $(subst -CFLAGS $(TB_OPT),-CFLAGS -g0,$(TB_FLAGS)) --output-groups $(TOP_GROUPS) \
  -MAKEFLAGS OPT_FAST=$(TOP_OPT_$(1)) -MAKEFLAGS OPT_GLOBAL=$(TOP_OPT_$(1)) -MAKEFLAGS OPT_SLOW=-O0 \
  --coverage-line --coverage-user $(TOP_SIZE_FLAGS)

# The case runner only passes its own plusargs, so every case calls this wrapper, which points
# the coverage file into the case folder. Cases run in parallel would otherwise overwrite one
# coverage.dat in the working folder.
define TOP_WRAPPER
#!/bin/sh
out=./results.txt
for arg in "$$@"; do
  case $$arg in +results=*) out=$${arg#+results=} ;; esac
done
exec "@BINARY@" "$$@" "+verilator+coverage+file+$${out%/*}/coverage.dat"
endef
export TOP_WRAPPER

define tb_top_rule
.PHONY: tb-build-$(1)
tb-build-$(1):
	@mkdir -p $(BUILD)/tb-$(1)
	cd $(REPO) && $(TOP_BUILD_PREFIX_$(1)) $(VERILATOR) $(call top_flags,$(1)) $(call tb_defines,$(1)) -f $(RTL_F) \
	  $(filter-out dv/tb/tb_top.sv,$(TB_SRC)) $(TOP_COV_SRC) dv/tb/tb_top.sv \
	  -Mdir $(BUILD)/tb-$(1)/obj -o Vtb_top > $(BUILD)/tb-$(1).build.log 2>&1 \
	  || (tail -40 $(BUILD)/tb-$(1).build.log; exit 1)
	@printf '%s\n' "$$$$TOP_WRAPPER" | sed 's|@BINARY@|$(BUILD)/tb-$(1)/obj/Vtb_top|' \
	  > $(BUILD)/tb-$(1)/Vtb_top
	@chmod +x $(BUILD)/tb-$(1)/Vtb_top

# the list top at one build, whose status test-top and coverage both read
.PHONY: top-run-$(1) test-top-$(1)
top-run-$(1): tb-build-$(1)
	@rm -rf $(BUILD)/tb-$(1)/cases $(BUILD)/tb-$(1)/run.status
	@$(PYTHON) $(REPO)/dv/tests/rh_run.py --list top --cfg $(1) --build $(BUILD)/tb-$(1) \
	  --jobs $(TOP_JOBS) > $(BUILD)/tb-$(1)/run.log 2>&1; echo $$$$? > $(BUILD)/tb-$(1)/run.status
	@cat $(BUILD)/tb-$(1)/run.log

test-top-$(1): top-run-$(1)
	@test "$$$$(cat $(BUILD)/tb-$(1)/run.status)" = 0
endef

$(foreach cfg,$(TOP_CFGS),$(eval $(call tb_top_rule,$(cfg))))

test-top: $(addprefix test-top-,$(TOP_CFGS))

# Builds that only run outside CI, without coverage. Verilator puts the C++ of a model into as
# many files as it has build jobs, and at 64/8/40 one such file took more than 6 GB in gcc while
# Verilator itself held another 6.5 GB. These builds therefore split the model into small
# functions, group them into RANGE_GROUPS files and compile them after Verilator has exited.
RANGE_SPLIT ?= --output-split 4000 --output-split-cfuncs 400
RANGE_GROUPS ?= 64
RANGE_BUILD_JOBS ?= 2
range_flags = $(subst --binary,--cc --main --exe,$(subst -j $(TB_BUILD_JOBS) --build-jobs $(TB_BUILD_JOBS),-j 1,$(TB_FLAGS))) \
  $(RANGE_SPLIT) --output-groups $(RANGE_GROUPS)

define tb_build_rule
.PHONY: tb-build-$(1)
tb-build-$(1):
	mkdir -p $(BUILD)/tb-$(1)
	cd $(REPO) && $(VERILATOR) $(range_flags) $(call tb_defines,$(1)) -f $(RTL_F) $(TB_SRC) \
	  -Mdir $(BUILD)/tb-$(1)/obj -o ../Vtb_top > $(BUILD)/tb-$(1).build.log 2>&1 \
	  || (tail -40 $(BUILD)/tb-$(1).build.log; exit 1)
	$(MAKE) -C $(BUILD)/tb-$(1)/obj -f Vtb_top.mk -j $(RANGE_BUILD_JOBS) >> $(BUILD)/tb-$(1).build.log 2>&1 \
	  || (tail -40 $(BUILD)/tb-$(1).build.log; exit 1)
endef

$(foreach cfg,$(RANGE_CFGS),$(eval $(call tb_build_rule,$(cfg))))

# short case list at the range builds, outside CI because of their build time
test-range: $(addprefix tb-build-,$(RANGE_CFGS))
	@status=0; for cfg in $(RANGE_CFGS); do \
	  $(PYTHON) $(REPO)/dv/tests/rh_run.py --list range --cfg $$cfg --build $(BUILD)/tb-$$cfg \
	    --jobs $(TOP_JOBS) --timeout 2400 || status=1; \
	done; exit $$status

# every named random seed, of which test-top runs a few; the cases go to a folder of their own,
# so they never meet the same case of test-top
test-random: $(addprefix tb-build-,$(RANDOM_CFGS))
	@status=0; for cfg in $(RANDOM_CFGS); do \
	  mkdir -p $(BUILD)/random-$$cfg; \
	  printf '%s\n' "$$TOP_WRAPPER" | sed "s|@BINARY@|$(BUILD)/tb-$$cfg/obj/Vtb_top|" \
	    > $(BUILD)/random-$$cfg/Vtb_top; chmod +x $(BUILD)/random-$$cfg/Vtb_top; \
	  $(PYTHON) $(REPO)/dv/tests/rh_run.py --list random --cfg $$cfg --build $(BUILD)/random-$$cfg \
	    --jobs $(TOP_JOBS) --timeout 2400 || status=1; \
	done; exit $$status

# the use-case rates on the default build of test-top; a case folder of its own, because
# abort_mid_pass is in both lists and the two lists may run at once
MEASURE_JOBS ?= $(TOP_JOBS)
MEASURE_TIMEOUT ?= 1800

measure: tb-build-default
	@mkdir -p $(BUILD)/measure
	@printf '%s\n' "$$TOP_WRAPPER" | sed 's|@BINARY@|$(BUILD)/tb-default/obj/Vtb_top|' \
	  > $(BUILD)/measure/Vtb_top
	@chmod +x $(BUILD)/measure/Vtb_top
	$(PYTHON) $(REPO)/dv/tests/rh_run.py --list measure --cfg default --build $(BUILD)/measure \
	  --jobs $(MEASURE_JOBS) --timeout $(MEASURE_TIMEOUT)

# use cases 1 and 2 on five named seeds each, outside CI for their run time; a case folder of
# its own, so the seeded runs never meet the cases of measure
SEEDS_TIMEOUT ?= 1800

.PHONY: measure-seeds
measure-seeds: tb-build-default
	@mkdir -p $(BUILD)/measure-seeds
	@printf '%s\n' "$$TOP_WRAPPER" | sed 's|@BINARY@|$(BUILD)/tb-default/obj/Vtb_top|' \
	  > $(BUILD)/measure-seeds/Vtb_top
	@chmod +x $(BUILD)/measure-seeds/Vtb_top
	$(PYTHON) $(REPO)/dv/tests/rh_run.py --list seeds --cfg default --build $(BUILD)/measure-seeds \
	  --jobs $(MEASURE_JOBS) --timeout $(SEEDS_TIMEOUT)

# the list regress on the default build of test-top, in a case folder of its own; its status is
# kept for coverage-regress
REGRESS_TIMEOUT ?= 3600

.PHONY: regress-run
regress-run: tb-build-default
	@rm -rf $(BUILD)/regress-default/cases $(BUILD)/regress-default/run.status
	@mkdir -p $(BUILD)/regress-default
	@printf '%s\n' "$$TOP_WRAPPER" | sed 's|@BINARY@|$(BUILD)/tb-default/obj/Vtb_top|' \
	  > $(BUILD)/regress-default/Vtb_top
	@chmod +x $(BUILD)/regress-default/Vtb_top
	@$(PYTHON) $(REPO)/dv/tests/rh_run.py --list regress --cfg default --build $(BUILD)/regress-default \
	  --jobs $(TOP_JOBS) --timeout $(REGRESS_TIMEOUT) > $(BUILD)/regress-default/run.log 2>&1; \
	  echo $$? > $(BUILD)/regress-default/run.status
	@cat $(BUILD)/regress-default/run.log

test-top-regress: regress-run
	@test "$$(cat $(BUILD)/regress-default/run.status)" = 0
