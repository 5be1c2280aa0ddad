# synthesis and layout with OpenROAD-flow-scripts, outside the per-landing CI
FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD := $(BUILD)/syn
SYN_CORES ?= 2
# the host wrapper binds the AXI struct types for the unit run of rh_host and the multiplexers
SYN_FILES = $(shell $(PYTHON) syn/flist.py $(REPO) $(RTL_F)) $(REPO)/syn/rh_syn_host.sv
SYN_PLATFORM := $(FLOW_HOME)/platforms/asap7

PNR_UNITS := rh_syn_host rh_jobseq rh_extract rh_rungen rh_fetch rh_mtree_node rh_tiebreak rh_write \
  rh_check rh_gather

# Units past 40,000 cells at the default are laid out at a reduced size, given as FAN_IN, LANES and
# MAX_KEY of their configuration struct, in a run folder of their own so that a synthesis at the
# default in build/syn/<unit> is never taken up by the layout. rh_gather depends on LANES alone.
PNR_CFG_rh_gather := 8 2 24
PNR_CFG_rh_mtree_node := 32 2 40
pnr_name = $(if $(PNR_CFG_$(1)),$(1)_reduced,$(1))

# one flow target in build/syn/<name>: $(1) name, $(2) top, $(3) parameters, $(4) flow target,
# $(5) a unit's reduced configuration
define syn_run
	@mkdir -p $(SYN_BUILD)/$(1)
	$(MAKE) -C $(SYN_BUILD)/$(1) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(REPO)/syn/config.mk FLOW_HOME=$(FLOW_HOME) NUM_CORES=$(SYN_CORES) \
	  WORK_HOME=$(SYN_BUILD)/$(1) RH_REPO=$(REPO) RH_TOP=$(2) RH_NICK=$(1) \
	  RH_PARAMS="$(3)" RH_CFG="$(5)" RH_FILES="$(SYN_FILES)" $(4)
endef

# static timing of a synthesized netlist at the slow corner: $(1) name, $(2) top, $(3) netlist if
# not the flow's own
define syn_sta
	cd $(SYN_BUILD)/$(1) && \
	  RH_NETLIST=$(or $(3),$(SYN_BUILD)/$(1)/results/asap7/$(1)/base/1_2_yosys.v) RH_TOP=$(2) \
	  RH_SDC=$(REPO)/syn/constraints.sdc RH_PLATFORM=$(SYN_PLATFORM) \
	  RH_REPORT=$(SYN_BUILD)/$(1)/sta_wc.txt \
	  sta -no_splash -exit $(REPO)/syn/sta.tcl > $(SYN_BUILD)/$(1)/sta_wc.log 2>&1
	@tail -n 4 $(SYN_BUILD)/$(1)/sta_wc.txt
endef

.PHONY: synth synth-small synth-default sta-small sta-default synth-glue synth-units pnr pnr-top \
  pnr-units
synth: synth-small synth-default sta-small sta-default

synth-small:
	$(call syn_run,top_small,rh_top_flat,FanIn 8 Lanes 2 MaxKey 24,synth)

synth-default:
	$(call syn_run,top_default,rh_top_flat,FanIn 32 Lanes 4 MaxKey 40,synth)

sta-small:
	$(call syn_sta,top_small,rh_top_flat)

sta-default:
	$(call syn_sta,top_default,rh_top_flat)

# The top level at the default with the units as black boxes, so that its own logic can be added to
# the unit figures. Only the Yosys netlist is built, because the flow cannot link black boxes. The
# front end refuses a black box with a type parameter, so rh_host and the two multiplexers stay in
# and are counted by module. Every module is kept, because the size estimate that decides which
# modules to flatten has no cost for a black box.
GLUE_BLACKBOXES := rh_jobseq rh_extract rh_rungen rh_fetch rh_mtree_node rh_tiebreak rh_write \
  rh_check rh_gather

# OpenSTA cannot read the parameters of the black box instances, so they are left out of its copy.
GLUE_NETLIST := $(SYN_BUILD)/top_glue/results/asap7/top_glue/base/1_2_yosys.v

synth-glue:
	$(call syn_run,top_glue,rh_top_flat,FanIn 32 Lanes 4 MaxKey 40,$(GLUE_NETLIST) \
	  SYNTH_BLACKBOXES="$(GLUE_BLACKBOXES)" SYNTH_MINIMUM_KEEP_SIZE=)
	perl -ne '$$c = $$1, next if /^  (\w+) #\($$/; $$_ = "  $$c $$1\n", $$c = "" if $$c && /^  \) (.*)$$/; print unless $$c' \
	  $(GLUE_NETLIST) > $(SYN_BUILD)/top_glue/sta_netlist.v
	$(call syn_sta,top_glue,rh_top_flat,$(SYN_BUILD)/top_glue/sta_netlist.v)

pnr-top:
	$(call syn_run,top_small,rh_top_flat,FanIn 8 Lanes 2 MaxKey 24,finish)
	$(call pnr_report,top_small,rh_top_flat,FanIn 8 Lanes 2 MaxKey 24)

synth-units:
	@for u in $(PNR_UNITS); do \
	  $(MAKE) -s syn-unit-synth-$$u || exit 1; \
	done

pnr-units:
	@for u in $(PNR_UNITS); do \
	  $(MAKE) -s syn-unit-$$u || exit 1; \
	done

syn-unit-%:
	$(call syn_run,$(call pnr_name,$*),$*,,finish,$(PNR_CFG_$*))
	$(call pnr_report,$(call pnr_name,$*),$*,,$(PNR_CFG_$*))

# figures of a finished layout: slack at every corner with the routed parasitics, then the summary
define pnr_report
	$(call syn_run,$(1),$(2),$(3),run RUN_SCRIPT=$(REPO)/syn/pnr_corners.tcl RUN_LOG_NAME_STEM=rh_corners,$(4))
	$(PYTHON) $(REPO)/syn/pnr_report.py $(SYN_BUILD)/$(1) $(1) | tee $(SYN_BUILD)/$(1)/pnr_report.txt
	@grep -q "^PASS" $(SYN_BUILD)/$(1)/pnr_report.txt
endef

pnr-report-%:
	$(call pnr_report,$(call pnr_name,$*),$*,,$(PNR_CFG_$*))

# one unit through synthesis only, then slow-corner timing of its netlist
syn-unit-synth-%:
	$(call syn_run,$*,$*,,synth)
	$(call syn_sta,$*,$*)

# the same at the size of its layout run
pnr-synth-%:
	$(call syn_run,$(call pnr_name,$*),$*,,synth,$(PNR_CFG_$*))
	$(call syn_sta,$(call pnr_name,$*),$*)

pnr: pnr-units pnr-top

-include dv/gate/gate.mk
