# gate-level simulation of the synthesized FAN_IN 8, LANES 2 build (make synth-small first),
# outside the per-landing CI
GATE_BUILD := $(BUILD)/gate
GATE_NETLIST ?= $(BUILD)/syn/top_small/results/asap7/top_small/base/1_2_yosys.v
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_VENDOR_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBERTY = $(foreach group,AO INVBUF OA SEQ SIMPLE, \
  $(firstword $(wildcard $(GATE_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*)))
GATE_MODELS := $(sort $(wildcard $(REPO)/syn/models/*.sv))
GATE_CASE ?= odd_counts
GATE_TIME := /usr/bin/time -v
GATE_CELL_MODELS := $(PYTHON) $(REPO)/dv/gate/cell_models.py $(GATE_LIBERTY)

.PHONY: gate gate-reset gate-top gate-cells gate-unit gate-inputs gate-units-top gate-unit-tb

gate: gate-cells gate-reset gate-top

# a check that cannot find its netlist, Liberty files or cell models fails
gate-inputs:
	@test -f $(GATE_NETLIST) || { echo "FAIL gate: no netlist $(GATE_NETLIST)"; exit 1; }
	@test $(words $(GATE_LIBERTY)) -eq 5 || { echo "FAIL gate: Liberty files missing"; exit 1; }
	@test -n "$(wildcard $(GATE_CELL_DIR)/*RVT*.v)" || { echo "FAIL gate: no cell models"; exit 1; }

# generated cell models against the vendor's, every combinational cell exhaustively
gate-cells:
	@test $(words $(GATE_LIBERTY)) -eq 5 || { echo "FAIL gate: Liberty files missing"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	$(PYTHON) $(REPO)/dv/gate/cell_check.py $(GATE_LIBERTY) --vendor $(GATE_VENDOR_CELLS) \
	  --folder $(GATE_BUILD)/cells > $(GATE_BUILD)/cells.log 2>&1 || true
	@grep -v "sorry:" $(GATE_BUILD)/cells.log | tail -5
	@grep -q "^PASS cell_check" $(GATE_BUILD)/cells.log

# a unit netlist of syn-unit-synth-<unit> on the vendor models against the primitive, inline and
# module forms, cycle by cycle under random inputs, with the peak memory of every build
GATE_UNIT ?= rh_check
GATE_UNIT_NETLIST = $(SYN_BUILD)/$(GATE_UNIT)/results/asap7/$(GATE_UNIT)/base/1_2_yosys.v

gate-unit:
	@test -f $(GATE_UNIT_NETLIST) || { echo "FAIL gate: no netlist $(GATE_UNIT_NETLIST)"; exit 1; }
	@test $(words $(GATE_LIBERTY)) -eq 5 || { echo "FAIL gate: Liberty files missing"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	$(PYTHON) $(REPO)/dv/gate/cell_check.py $(GATE_LIBERTY) --vendor $(GATE_VENDOR_CELLS) \
	  --models $(GATE_MODELS) --netlist $(GATE_UNIT_NETLIST) --top $(GATE_UNIT) \
	  --folder $(GATE_BUILD)/unit-$(GATE_UNIT) > $(GATE_BUILD)/unit-$(GATE_UNIT).log 2>&1 || true
	@grep -v -e "sorry:" -e "^%Warning" -e "^ " $(GATE_BUILD)/unit-$(GATE_UNIT).log | tail -12
	@grep -q "^PASS netlist_check" $(GATE_BUILD)/unit-$(GATE_UNIT).log

# The netlist is rewritten onto primitives generated from the Liberty views, because the
# vendor models cost Icarus about 14 KB per cell instance and the netlist would not fit in
# memory. Every flop starts at X and the control outputs must be known through reset.
gate-reset: gate-inputs
	@mkdir -p $(GATE_BUILD)/reset
	$(GATE_CELL_MODELS) --primitives $(GATE_BUILD)/reset/primitives.v \
	  --netlist $(GATE_NETLIST) --netlist-out $(GATE_BUILD)/reset/netlist.v
	$(GATE_TIME) iverilog -g2012 -o $(GATE_BUILD)/reset/reset.vvp -s tb_gate_reset \
	  $(REPO)/dv/gate/tb_gate_reset.sv $(GATE_BUILD)/reset/netlist.v $(GATE_MODELS) \
	  $(GATE_BUILD)/reset/primitives.v > $(GATE_BUILD)/reset.build.log 2>&1 \
	  || { tail -20 $(GATE_BUILD)/reset.build.log; exit 1; }
	@grep -E "Maximum resident|Elapsed" $(GATE_BUILD)/reset.build.log
	$(GATE_TIME) vvp -n $(GATE_BUILD)/reset/reset.vvp > $(GATE_BUILD)/reset.log 2>&1; \
	  grep -v "^\s" $(GATE_BUILD)/reset.log | tail -5; \
	  grep -E "Maximum resident|Elapsed" $(GATE_BUILD)/reset.log
	@grep -q "^PASS tb_gate_reset" $(GATE_BUILD)/reset.log

# One top-level case through the netlist, with rh_top replaced by its gate-level stand-in. The
# cells are written inline as assignments and always blocks, which Verilator holds in about half
# the memory of the module form. The timeline monitor is left out, because it binds to signals
# inside rh_top, which the netlist does not keep.
GATE_TB_SRC = $(filter-out dv/tb/rh_tb_timeline.sv,$(TB_SRC))

gate-top: gate-inputs
	@mkdir -p $(GATE_BUILD)/top
	$(GATE_CELL_MODELS) --inline --netlist $(GATE_NETLIST) --netlist-out $(GATE_BUILD)/top/netlist.v
	cd $(REPO) && $(GATE_TIME) $(VERILATOR) $(TB_FLAGS) -j 1 --build-jobs 1 $(call tb_defines,small) \
	  rtl/common/rh_pkg.sv dv/gate/rh_top_gate.sv $(GATE_BUILD)/top/netlist.v $(GATE_MODELS) \
	  $(GATE_TB_SRC) -Mdir $(GATE_BUILD)/top/obj -o ../Vtb_top > $(GATE_BUILD)/top.build.log 2>&1 \
	  || { tail -40 $(GATE_BUILD)/top.build.log; exit 1; }
	@grep -E "Maximum resident|Elapsed" $(GATE_BUILD)/top.build.log
	$(PYTHON) $(REPO)/dv/tests/rh_run.py --case $(GATE_CASE) --cfg small --build $(GATE_BUILD)/top \
	  --jobs 1 --timeout 7200

# Unit netlists of syn-unit-synth-<unit> in place of their RTL inside the top-level testbench at
# the default build, for when the whole small netlist does not fit in memory. Each netlist
# replaces the RTL module of the same name, and its submodules are renamed so that they never
# replace an RTL module that the rest of the design uses with other parameters. The unit runs take
# the default configuration, which is the only one this target builds, so the Cfg that rh_top
# passes, and finds nothing to set in a netlist, has the value the netlist was synthesized with.
# The cells are written inline, because Verilator mis-simulates the platform's flop models: their
# user-defined primitives miss a clock edge in the time step in which the data input changes too,
# so a flop fed by another flop on the same clock never loads.
GATE_UNITS ?= rh_write rh_jobseq rh_check
GATE_UNITS_BUILD = $(GATE_BUILD)/units-$(subst $(eval) ,-,$(strip $(GATE_UNITS)))
gate_unit_netlist = $(SYN_BUILD)/$(1)/results/asap7/$(1)/base/1_2_yosys.v

# A port of the RTL that the netlist lacks would be left open without a word, so every pin that
# is not found fails the build, and the parameters that are not found are listed.
define gate_pin_check
	@if grep -q "PINNOTFOUND.*Pin not found" $(1); then \
	  grep "PINNOTFOUND.*Pin not found" $(1) | head -5; echo "FAIL gate: netlist port missing"; exit 1; fi
	@echo "parameters not found in the netlists:" \
	  "$$(grep -o "Parameter not found: '[^']*'" $(1) | sort | uniq -c | tr -s ' ' | tr '\n' ';')"
endef

# the layout wrappers that declare AXI types at file scope stay out of the testbench build
GATE_RTL_FILES = $(filter-out $(foreach wrapper,rh_syn_host rh_syn_host_unit rh_syn_axi_rd_mux \
  rh_syn_axi_wr_mux,%/$(wrapper).sv),$(SYN_FILES))

gate-units-top:
	@for unit in $(GATE_UNITS); do \
	  test -f $(call gate_unit_netlist,$$unit) || { echo "FAIL gate: no netlist of $$unit"; exit 1; }; \
	done
	@test $(words $(GATE_LIBERTY)) -eq 5 || { echo "FAIL gate: Liberty files missing"; exit 1; }
	@rm -rf $(GATE_UNITS_BUILD) && mkdir -p $(GATE_UNITS_BUILD)
	@for unit in $(GATE_UNITS); do \
	  $(GATE_CELL_MODELS) --inline --private $$unit \
	    --netlist $(call gate_unit_netlist,$$unit) --netlist-out $(GATE_UNITS_BUILD)/$$unit.v || exit 1; \
	done
	@for file in $(GATE_RTL_FILES); do \
	  case " $(GATE_UNITS) " in *" $$(basename $$file .sv) "*) ;; *) echo $$file ;; esac; \
	done > $(GATE_UNITS_BUILD)/rtl.f
	@echo "$(words $(GATE_UNITS)) netlists," \
	  "$$(wc -l < $(GATE_UNITS_BUILD)/rtl.f) of $(words $(GATE_RTL_FILES)) RTL files kept"
	cd $(REPO) && $(GATE_TIME) $(VERILATOR) $(TB_FLAGS) -j 2 --build-jobs 2 --output-groups $(TOP_GROUPS) \
	  -Wwarn-PINNOTFOUND \
	  $(call tb_defines,default) -f $(GATE_UNITS_BUILD)/rtl.f \
	  $(addprefix $(GATE_UNITS_BUILD)/,$(addsuffix .v,$(GATE_UNITS))) $(GATE_MODELS) $(TB_SRC) \
	  -Mdir $(GATE_UNITS_BUILD)/obj -o ../Vtb_top > $(GATE_UNITS_BUILD)/build.log 2>&1 \
	  || { tail -40 $(GATE_UNITS_BUILD)/build.log; exit 1; }
	$(call gate_pin_check,$(GATE_UNITS_BUILD)/build.log)
	@grep -E "Maximum resident|Elapsed" $(GATE_UNITS_BUILD)/build.log
	$(PYTHON) $(REPO)/dv/tests/rh_run.py --case $(GATE_CASE) --cfg default \
	  --build $(GATE_UNITS_BUILD) --jobs 1 --timeout 7200

# A unit testbench with the netlist of syn-unit-synth-<unit> in place of the unit's RTL, at the
# configuration that the netlist was synthesized with. The merge node runs in the two-way tree,
# which holds one node.
GATE_TB_UNIT ?= rh_jobseq
GATE_TB_BUILD = $(GATE_BUILD)/tb-$(GATE_TB_UNIT)

GATE_TB_TOP_rh_jobseq := tb_rh_jobseq
GATE_TB_SRC_rh_jobseq = $(JOBSEQ_RTL) $(JOBSEQ_TB)
GATE_TB_FLAGS_rh_jobseq = -I$(REPO)/dv/unit/jobseq -GFanIn=32 -GLanes=4 -GMaxKey=40
GATE_TB_RUNS_rh_jobseq := plain

GATE_TB_TOP_rh_write := tb_rh_write
GATE_TB_SRC_rh_write = $(WRITE_RTL) $(FETCH_DV)/tb_rh_write.sv
GATE_TB_FLAGS_rh_write = -I$(FETCH_DV) -GLanes=4 -GSeed=22
GATE_TB_RUNS_rh_write := plain

GATE_TB_TOP_rh_check := tb_rh_check
GATE_TB_SRC_rh_check = $(WRITE_RTL) $(FETCH_DV)/tb_rh_check.sv
GATE_TB_FLAGS_rh_check = -I$(FETCH_DV) -GLanes=4
GATE_TB_RUNS_rh_check := plain

GATE_TB_TOP_rh_mtree_node := tb_rh_mtree
GATE_TB_SRC_rh_mtree_node = $(MTREE_SRC) $(MTREE_TB)
GATE_TB_FLAGS_rh_mtree_node = --x-assign unique --x-initial unique -GFanIn=2 -GLanes=4
GATE_TB_RUNS_rh_mtree_node := +scenario=mixed,+verilator+seed+$(MTREE_SEED_first) \
  +scenario=mixed,+rtl_engine,+verilator+seed+$(MTREE_SEED_first) \
  +scenario=mixed,+rtl_engine,+stalls=70,+verilator+seed+$(MTREE_SEED_second) \
  +scenario=review,+rtl_engine,+verilator+seed+$(MTREE_SEED_first)

gate-unit-tb:
	@test -n "$(GATE_TB_TOP_$(GATE_TB_UNIT))" || { echo "FAIL gate: no testbench for $(GATE_TB_UNIT)"; exit 1; }
	@test -f $(call gate_unit_netlist,$(GATE_TB_UNIT)) || \
	  { echo "FAIL gate: no netlist $(call gate_unit_netlist,$(GATE_TB_UNIT))"; exit 1; }
	@test $(words $(GATE_LIBERTY)) -eq 5 || { echo "FAIL gate: Liberty files missing"; exit 1; }
	@rm -rf $(GATE_TB_BUILD) && mkdir -p $(GATE_TB_BUILD)
	$(GATE_CELL_MODELS) --inline --private $(GATE_TB_UNIT) \
	  --netlist $(call gate_unit_netlist,$(GATE_TB_UNIT)) --netlist-out $(GATE_TB_BUILD)/netlist.v
	$(GATE_TIME) $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT \
	  -Wwarn-PINNOTFOUND -j 2 --build-jobs 2 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
	  $(GATE_TB_FLAGS_$(GATE_TB_UNIT)) --top-module $(GATE_TB_TOP_$(GATE_TB_UNIT)) \
	  $(filter-out %/$(GATE_TB_UNIT).sv,$(GATE_TB_SRC_$(GATE_TB_UNIT))) $(GATE_TB_BUILD)/netlist.v \
	  $(GATE_MODELS) -Mdir $(GATE_TB_BUILD)/obj -o ../sim \
	  > $(GATE_TB_BUILD)/build.log 2>&1 || { tail -40 $(GATE_TB_BUILD)/build.log; exit 1; }
	$(call gate_pin_check,$(GATE_TB_BUILD)/build.log)
	@grep -E "Maximum resident|Elapsed" $(GATE_TB_BUILD)/build.log
	@for run in $(GATE_TB_RUNS_$(GATE_TB_UNIT)); do \
	  name=$$(echo $$run | tr '+=,' '__-'); log=$(GATE_TB_BUILD)/run$$name.log; \
	  $(GATE_TB_BUILD)/sim $$(echo $$run | tr ',' ' ' | sed 's/^plain$$//') > $$log 2>&1; status=$$?; \
	  if [ $$status -eq 0 ] && grep -q "^PASS" $$log; then echo "PASS $(GATE_TB_UNIT) $$run"; \
	  else grep -v "^-" $$log | tail -12; echo "FAIL $(GATE_TB_UNIT) $$run"; exit 1; fi; \
	done
