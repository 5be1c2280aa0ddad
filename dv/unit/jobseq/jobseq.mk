REPO ?= $(CURDIR)

JOBSEQ_BUILD := $(REPO)/build/jobseq
JOBSEQ_RTL := $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/jobseq/rh_jobseq.f))
JOBSEQ_TB := $(REPO)/dv/unit/jobseq/tb_rh_jobseq_model.sv $(REPO)/dv/unit/jobseq/tb_rh_jobseq.sv

# name:fan_in:lanes:max_key
JOBSEQ_CONFIGS := fan8:8:4:40 fan32:32:4:40 lanes2:16:2:40 lanes8:64:8:24

.PHONY: test-jobseq lint-jobseq elab-jobseq

# a run takes about a second, so the model is compiled without optimization to keep builds short
define jobseq_test
.PHONY: test-jobseq-$(1)
test-jobseq-$(1):
	mkdir -p $(JOBSEQ_BUILD)/$(1)
	verilator --binary --timing --assert -j 2 -O2 -Wno-lint -Wno-style \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  -I$(REPO)/dv/unit/jobseq -GFanIn=$(2) -GLanes=$(3) -GMaxKey=$(4) --top-module tb_rh_jobseq \
	  -Mdir $(JOBSEQ_BUILD)/$(1) -o sim \
	  $(JOBSEQ_RTL) $(JOBSEQ_TB) > $(JOBSEQ_BUILD)/$(1)/build.log 2>&1 \
	  || (cat $(JOBSEQ_BUILD)/$(1)/build.log; exit 1)
	$(JOBSEQ_BUILD)/$(1)/sim | tee $(JOBSEQ_BUILD)/$(1)/sim.log
	grep -q "^PASS tb_rh_jobseq fan_in $(2) lanes $(3) max_key $(4)$$$$" $(JOBSEQ_BUILD)/$(1)/sim.log
test-jobseq: test-jobseq-$(1)
endef

$(foreach config,$(JOBSEQ_CONFIGS),$(eval $(call jobseq_test,$(word 1,$(subst :, ,$(config))),$(word 2,$(subst :, ,$(config))),$(word 3,$(subst :, ,$(config))),$(word 4,$(subst :, ,$(config))))))

lint-jobseq:
	verilator --lint-only -Wall $(REPO)/rtl/jobseq/rh_jobseq.vlt $(JOBSEQ_RTL) --top-module rh_jobseq
	slang --top rh_jobseq $(JOBSEQ_RTL)

elab-jobseq:
	mkdir -p $(JOBSEQ_BUILD)
	yosys -q -l $(JOBSEQ_BUILD)/elab.log -p "read_slang -DSYNTHESIS $(JOBSEQ_RTL) --top rh_jobseq; proc; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$sr"
