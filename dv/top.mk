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

.PHONY: test-top test-range test-random measure tb-build

tb-build: $(addprefix tb-build-,$(TOP_CFGS))

define tb_build_rule
.PHONY: tb-build-$(1)
tb-build-$(1):
	mkdir -p $(BUILD)/tb-$(1)
	cd $(REPO) && $(VERILATOR) $(TB_FLAGS) $(call tb_defines,$(1)) -f $(RTL_F) $(TB_SRC) \
	  -Mdir $(BUILD)/tb-$(1)/obj -o ../Vtb_top > $(BUILD)/tb-$(1).build.log 2>&1 \
	  || (tail -40 $(BUILD)/tb-$(1).build.log; exit 1)
endef

$(foreach cfg,default small $(RANGE_CFGS),$(eval $(call tb_build_rule,$(cfg))))

test-top: tb-build
	@status=0; for cfg in $(TOP_CFGS); do \
	  $(PYTHON) $(REPO)/dv/tests/rh_run.py --list top --cfg $$cfg --build $(BUILD)/tb-$$cfg \
	    --jobs $(TOP_JOBS) || status=1; \
	done; exit $$status

# short case list at the range builds, outside CI because of their build time
test-range: $(addprefix tb-build-,$(RANGE_CFGS))
	@status=0; for cfg in $(RANGE_CFGS); do \
	  $(PYTHON) $(REPO)/dv/tests/rh_run.py --list range --cfg $$cfg --build $(BUILD)/tb-$$cfg \
	    --jobs $(TOP_JOBS) --timeout 2400 || status=1; \
	done; exit $$status

# every named random seed, of which test-top runs a few
test-random: $(addprefix tb-build-,$(RANDOM_CFGS))
	@status=0; for cfg in $(RANDOM_CFGS); do \
	  $(PYTHON) $(REPO)/dv/tests/rh_run.py --list random --cfg $$cfg --build $(BUILD)/tb-$$cfg \
	    --jobs $(TOP_JOBS) --timeout 2400 || status=1; \
	done; exit $$status

# The measurement build compiles the per-cycle code at -O1, because gcc -O2 ran for more than
# 25 minutes on one generated file. The level goes through OPT_FAST and OPT_GLOBAL, so -g0
# stands in for the -O0 of TB_OPT, which would otherwise win.
MEASURE_OPT ?= -O1
MEASURE_BUILD_JOBS ?= $(shell n=$(NPROC); echo $$(( n > 2 ? n * 3 / 4 : n )))
MEASURE_GROUPS ?= 24
MEASURE_JOBS ?= 2
MEASURE_TIMEOUT ?= 1800

.PHONY: tb-build-measure
tb-build-measure:
	mkdir -p $(BUILD)/tb-measure
	cd $(REPO) && $(VERILATOR) $(subst -CFLAGS $(TB_OPT),-CFLAGS -g0,$(TB_FLAGS)) \
	  --build-jobs $(MEASURE_BUILD_JOBS) --output-groups $(MEASURE_GROUPS) \
	  -MAKEFLAGS OPT_FAST=$(MEASURE_OPT) -MAKEFLAGS OPT_GLOBAL=$(MEASURE_OPT) -MAKEFLAGS OPT_SLOW=-O0 \
	  $(call tb_defines,default) -f $(RTL_F) $(TB_SRC) \
	  -Mdir $(BUILD)/tb-measure/obj -o ../Vtb_top > $(BUILD)/tb-measure.build.log 2>&1 \
	  || (tail -40 $(BUILD)/tb-measure.build.log; exit 1)

measure: tb-build-measure
	$(PYTHON) $(REPO)/dv/tests/rh_run.py --list measure --cfg default --build $(BUILD)/tb-measure \
	  --jobs $(MEASURE_JOBS) --timeout $(MEASURE_TIMEOUT)
