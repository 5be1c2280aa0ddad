# synthesis and layout with OpenROAD-flow-scripts, outside the per-landing CI
FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD := $(BUILD)/syn
SYN_CORES ?= $(shell nproc)
# The wrappers bind the struct types of a module that has no usable default for them: the register
# and AXI types of rh_host and each multiplexer alone, and of rh_host with both multiplexers.
SYN_WRAPPERS := rh_syn_host rh_syn_host_unit rh_syn_axi_rd_mux rh_syn_axi_wr_mux
SYN_FILES = $(shell $(PYTHON) syn/flist.py $(REPO) $(RTL_F)) \
  $(foreach wrapper,$(SYN_WRAPPERS),$(REPO)/syn/$(wrapper).sv)
SYN_PLATFORM := $(FLOW_HOME)/platforms/asap7

# Both builds are past 40,000 cells, so each is laid out unit by unit, with rh_host and each
# multiplexer through its wrapper. The default build also lays out one merge node at the key width
# of the default, since rh_mtree itself is laid out at 8/2/24.
PNR_UNITS := rh_syn_host_unit rh_syn_axi_rd_mux rh_syn_axi_wr_mux rh_check rh_write rh_gather \
  rh_tiebreak rh_jobseq rh_extract rh_mtree rh_fetch rh_rungen
PNR_UNITS_DEFAULT := rh_mtree_node $(PNR_UNITS)

# A unit past 40,000 cells at the default is laid out at a reduced size, given as FAN_IN, LANES and
# MAX_KEY of its configuration struct, in a run folder of its own so that a synthesis at the default
# in build/syn/<unit> is never taken up by the layout. The merge node keeps FAN_IN 32 and MAX_KEY
# 40, because LANES 2 alone brings it below 40,000 cells and keeps every structure of the node.
# rh_jobseq is past 40,000 cells at every size and no smaller at 8/2/24, so it keeps the default.
PNR_CFG_rh_mtree_node := 32 2 40
PNR_CFG_rh_write := 8 2 24
PNR_CFG_rh_gather := 8 2 24
PNR_CFG_rh_tiebreak := 8 2 24
PNR_CFG_rh_extract := 8 2 24
PNR_CFG_rh_mtree := 8 2 24
PNR_CFG_rh_fetch := 8 2 24
PNR_CFG_rh_rungen := 8 2 24
pnr_name = $(if $(PNR_CFG_$(1)),$(1)_reduced,$(1))

# The small build is laid out unit by unit at its own size. A unit whose run for the default is
# already at that size shares that run.
PNR_SMALL_CFG := 8 2 24
same_text = $(if $(subst x$(1),,x$(2))$(subst x$(2),,x$(1)),,same)
small_name = $(if $(call same_text,$(PNR_CFG_$(1)),$(PNR_SMALL_CFG)),$(1)_reduced,$(1)_small)

# Flow settings of one unit. The register files of rh_gather get a 3 micron halo, because with 2
# microns its global routing ended with 1,248 overflows, nearly all on the tracks between them.
PNR_FLOW_rh_gather := MACRO_PLACE_HALO="3 3"
# The host wrapper gets a larger core. At 35 % its global routing kept 986 overflows, all within
# 15 microns of the die edge and most along the top and left, where the hold buffers of the port
# paths were legalized beside the port registers and filled the rows to over 90 % of their area.
PNR_FLOW_rh_syn_host := CORE_UTILIZATION=20
# The multiplexers alone get a square die whose perimeter holds their pins two tracks apart on M4
# and M5 alone, 0.096 microns a pin, so that with M6 and M7 also open the pins take about a quarter
# of the edge tracks (3,389 pins for the read side, 5,254 for the write side). At 35 % the write
# side would get about 350 microns of perimeter against the 504 that this asks for. rh_host alone
# (2,263 pins) gets about 230 microns at the default, above its 217.
PNR_FLOW_rh_syn_axi_rd_mux := CORE_UTILIZATION= DIE_AREA="0 0 82 82" CORE_AREA="1 1 81 81"
PNR_FLOW_rh_syn_axi_wr_mux := CORE_UTILIZATION= DIE_AREA="0 0 126 126" CORE_AREA="1 1 125 125"

# one flow target in build/syn/<name>: $(1) name, $(2) top, $(3) parameters, $(4) flow target,
# $(5) a unit's reduced configuration
define syn_run
	@mkdir -p $(SYN_BUILD)/$(1)
	$(MAKE) -C $(SYN_BUILD)/$(1) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(REPO)/syn/config.mk FLOW_HOME=$(FLOW_HOME) NUM_CORES=$(SYN_CORES) \
	  WORK_HOME=$(SYN_BUILD)/$(1) RH_REPO=$(REPO) RH_TOP=$(2) RH_NICK=$(1) \
	  RH_PARAMS="$(3)" RH_CFG="$(5)" RH_FILES="$(SYN_FILES)" $(PNR_FLOW_$(2)) $(4)
endef

# static timing of a synthesized netlist at the slow corner: $(1) name, $(2) top, $(3) netlists if
# not the flow's own, $(4) timing models of units
define syn_sta
	cd $(SYN_BUILD)/$(1) && \
	  RH_NETLIST="$(or $(3),$(SYN_BUILD)/$(1)/results/asap7/$(1)/base/1_2_yosys.v)" RH_TOP=$(2) \
	  RH_MODELS="$(4)" \
	  RH_REPO=$(REPO) RH_SDC=$(REPO)/syn/constraints.sdc RH_PLATFORM=$(SYN_PLATFORM) \
	  RH_REPORT=$(SYN_BUILD)/$(1)/sta_wc.txt \
	  sta -no_splash -exit $(REPO)/syn/sta.tcl > $(SYN_BUILD)/$(1)/sta_wc.log 2>&1
	@grep -E "^(cells|black boxes|flop to flop|port to port paths|tns|worst slack)" $(SYN_BUILD)/$(1)/sta_wc.txt
endef

.PHONY: synth synth-small synth-default sta-small sta-default synth-glue sta-linked-default \
  synth-units pnr pnr-top pnr-units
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
# the unit figures and the unit netlists can be linked to it. Only the Yosys netlist is built,
# because the flow cannot link black boxes. rh_host and the two multiplexers stay in and are counted
# by module. Every module is kept, because the size estimate that decides which modules to flatten
# has no cost for a black box.
GLUE_BLACKBOXES := rh_jobseq rh_extract rh_rungen rh_fetch rh_mtree_node rh_tiebreak rh_write \
  rh_check rh_gather
GLUE_NETLIST := $(SYN_BUILD)/top_glue/results/asap7/top_glue/base/1_2_yosys.v

synth-glue:
	$(call syn_run,top_glue,rh_top_flat,FanIn 32 Lanes 4 MaxKey 40,$(GLUE_NETLIST) \
	  SYNTH_CANONICALIZE_TCL=$(REPO)/syn/glue.tcl RH_GLUE_UNITS="$(GLUE_BLACKBOXES)" \
	  SYNTH_MINIMUM_KEEP_SIZE=)
	$(call syn_sta,top_glue,rh_top_flat,$(GLUE_NETLIST))

# The default build timed whole: the glue netlist with the netlist of every unit synthesized alone
# at its default, under the top level's own constraints. A unit in LINKED_MODELS takes the timing
# model extracted from its netlist instead, which keeps the paths through its ports and drops its
# inner ones. A unit in LINKED_BLACKBOXES is left out and stays a black box, so no path into or out
# of it is timed. LINKED_NETLIST_<unit> takes a unit's netlist from another run folder, and
# LINKED_RUN names the run folder.
LINKED_RUN ?= linked_default
LINKED_MODELS ?=
LINKED_BLACKBOXES ?=
linked_units = $(filter-out $(LINKED_BLACKBOXES) $(LINKED_MODELS),$(GLUE_BLACKBOXES))
linked_models = $(filter-out $(LINKED_BLACKBOXES),$(LINKED_MODELS))
unit_netlist = $(or $(LINKED_NETLIST_$(1)),$(SYN_BUILD)/$(1)/results/asap7/$(1)/base/1_2_yosys.v)
unit_model = $(if $(LINKED_NETLIST_$(1)),$(SYN_BUILD)/$(LINKED_RUN),$(SYN_BUILD)/$(1))/$(1)_model.lib
linked_netlists = $(GLUE_NETLIST) $(foreach unit,$(linked_units),$(call unit_netlist,$(unit)))
linked_expected = $(foreach unit,$(sort $(LINKED_BLACKBOXES)),$(unit) $(if $(filter rh_mtree_node,$(unit)),31,1),)
linked_needs = $(foreach unit,$(linked_units) $(linked_models), \
  $(if $(LINKED_NETLIST_$(unit)),,syn-netlist-$(unit)))

# timing model of one unit netlist
define model_rule
$(call unit_model,$(1)): $(call unit_netlist,$(1))
	@mkdir -p $$(@D)
	cd $$(@D) && RH_TOP=$(1) RH_PLATFORM=$(SYN_PLATFORM) RH_NETLIST=$$< RH_MODEL=$$@ \
	  sta -no_splash -exit $(REPO)/syn/model.tcl > $$(@D)/$(1)_model.log 2>&1
endef
$(foreach unit,$(GLUE_BLACKBOXES),$(eval $(call model_rule,$(unit))))

sta-linked-default: synth-glue $(linked_needs) $(foreach unit,$(linked_models),$(call unit_model,$(unit)))
	@mkdir -p $(SYN_BUILD)/$(LINKED_RUN)
	@! grep -h "^module" $(linked_netlists) | sort | uniq -d | grep . || \
	  { echo "sta-linked-default: a module is defined twice"; exit 1; }
	$(call syn_sta,$(LINKED_RUN),rh_top_flat,$(linked_netlists), \
	  $(foreach unit,$(linked_models),$(call unit_model,$(unit))))
	@found="$$(sed -n 's/^black boxes [0-9]*: //p' $(SYN_BUILD)/$(LINKED_RUN)/sta_wc.txt)"; \
	  expected="$(linked_expected)"; \
	  test "$$found" = "$${expected%,}" || { echo "sta-linked-default: black boxes $$found"; exit 1; }

synth-units:
	@for u in $(PNR_UNITS_DEFAULT); do \
	  $(MAKE) -s syn-unit-synth-$$u || exit 1; \
	done

# Every run of a build is taken to its end even where an earlier one missed, and the target then
# fails if any run missed or left no report. $(1) target prefix, $(2) run name function, $(3) title,
# $(4) units
define pnr_build
	@for u in $(4); do \
	  $(MAKE) -s $(1)-$$u || true; \
	done
	@echo "$(3):"; missed=0; \
	  for run in $(foreach unit,$(4),$(unit):$(call $(2),$(unit))); do \
	    report=$(SYN_BUILD)/$${run#*:}/pnr_report.txt; \
	    result=$$(tail -n 1 $$report 2>/dev/null | grep -E "^(PASS|MISS) " || echo "NO-REPORT $${run#*:}"); \
	    echo "  $${run%%:*} $$result"; \
	    case "$$result" in PASS*) ;; *) missed=1;; esac; \
	  done; \
	  test $$missed -eq 0
endef

pnr-units:
	$(call pnr_build,syn-unit,pnr_name,default build unit by unit,$(PNR_UNITS_DEFAULT))

pnr-top:
	$(call pnr_build,syn-small,small_name,small build unit by unit,$(PNR_UNITS))

pnr:
	@status=0; \
	  $(MAKE) -s pnr-units || status=1; \
	  $(MAKE) -s pnr-top || status=1; \
	  exit $$status

# one unit laid out for the default build, then its report
syn-unit-%:
	rm -f $(SYN_BUILD)/$(call pnr_name,$*)/pnr_report.txt
	$(call syn_run,$(call pnr_name,$*),$*,,finish,$(PNR_CFG_$*))
	$(call pnr_report,$(call pnr_name,$*),$*,,$(PNR_CFG_$*))

# one unit laid out for the small build, then its report
syn-small-%:
	rm -f $(SYN_BUILD)/$(call small_name,$*)/pnr_report.txt
	$(call syn_run,$(call small_name,$*),$*,,finish,$(PNR_SMALL_CFG))
	$(call pnr_report,$(call small_name,$*),$*,,$(PNR_SMALL_CFG))

# figures of a finished layout: slack at every corner with the routed parasitics, then the summary
define pnr_report
	$(call syn_run,$(1),$(2),$(3),run RUN_SCRIPT=$(REPO)/syn/pnr_corners.tcl RUN_LOG_NAME_STEM=rh_corners,$(4))
	$(PYTHON) $(REPO)/syn/pnr_report.py $(SYN_BUILD)/$(1) $(1) | tee $(SYN_BUILD)/$(1)/pnr_report.txt
	@grep -q "^PASS" $(SYN_BUILD)/$(1)/pnr_report.txt
endef

pnr-report-%:
	$(call pnr_report,$(call pnr_name,$*),$*,,$(PNR_CFG_$*))

# one unit up to global placement and resizing, which do not depend on the clock tree or its port
# reference, in the run folder of its layout
pnr-place-%:
	$(call syn_run,$(call pnr_name,$*),$*,,place,$(PNR_CFG_$*))

# one unit up to global routing, which finish can later resume
pnr-grt-%:
	$(call syn_run,$(call pnr_name,$*),$*,,grt,$(PNR_CFG_$*))

# one unit through synthesis only, then slow-corner timing of its netlist
syn-unit-synth-%:
	$(call syn_run,$*,$*,,synth)
	$(call syn_sta,$*,$*)

# one unit through synthesis only, without timing
syn-netlist-%:
	$(call syn_run,$*,$*,,synth)

# the same at the size of its layout run for the default build
pnr-synth-%:
	$(call syn_run,$(call pnr_name,$*),$*,,synth,$(PNR_CFG_$*))
	$(call syn_sta,$(call pnr_name,$*),$*)

-include dv/gate/gate.mk
