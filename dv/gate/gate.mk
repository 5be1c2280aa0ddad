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

.PHONY: gate gate-reset gate-top gate-cells gate-unit gate-inputs gate-units-top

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
# replaces the RTL module of the same name. The unit runs take the default configuration, which
# is the only one this target builds, so the Cfg that rh_top passes, and finds nothing to set in
# a netlist, has the value the netlist was synthesized with. GATE_FORM vendor simulates the cells with the platform's own models,
# inline with the generated assignments, which take less memory.
GATE_UNITS ?= rh_rungen
GATE_FORM ?= vendor
GATE_UNITS_BUILD = $(GATE_BUILD)/units-$(subst $(eval) ,-,$(strip $(GATE_UNITS)))-$(GATE_FORM)
gate_unit_netlist = $(SYN_BUILD)/$(1)/results/asap7/$(1)/base/1_2_yosys.v

gate-units-top:
	@for unit in $(GATE_UNITS); do \
	  test -f $(call gate_unit_netlist,$$unit) || { echo "FAIL gate: no netlist of $$unit"; exit 1; }; \
	done
	@test -n "$(wildcard $(GATE_CELL_DIR)/*RVT*.v)" || { echo "FAIL gate: no cell models"; exit 1; }
	@case "$(GATE_FORM)" in vendor|inline) ;; *) echo "FAIL gate: form $(GATE_FORM)"; exit 1 ;; esac
	@rm -rf $(GATE_UNITS_BUILD) && mkdir -p $(GATE_UNITS_BUILD)
	@for unit in $(GATE_UNITS); do \
	  if [ "$(GATE_FORM)" = inline ]; then \
	    $(GATE_CELL_MODELS) --inline --netlist $(call gate_unit_netlist,$$unit) \
	      --netlist-out $(GATE_UNITS_BUILD)/$$unit.v || exit 1; \
	  else cp $(call gate_unit_netlist,$$unit) $(GATE_UNITS_BUILD)/$$unit.v; fi; \
	  sed -n 's/^module \\\?\([^ (]*\).*/\1/p' $(GATE_UNITS_BUILD)/$$unit.v \
	    >> $(GATE_UNITS_BUILD)/netlist_modules.txt; \
	done
	@for file in $(filter-out %/rh_syn_host.sv,$(SYN_FILES)); do \
	  grep -qxF "$$(basename $$file .sv)" $(GATE_UNITS_BUILD)/netlist_modules.txt || echo $$file; \
	done > $(GATE_UNITS_BUILD)/rtl.f
	@echo "$$(grep -c . $(GATE_UNITS_BUILD)/netlist_modules.txt) netlist modules," \
	  "$$(wc -l < $(GATE_UNITS_BUILD)/rtl.f) of $(words $(filter-out %/rh_syn_host.sv,$(SYN_FILES))) RTL files kept"
	cd $(REPO) && $(GATE_TIME) $(VERILATOR) $(TB_FLAGS) -j 2 --build-jobs 2 --output-groups $(TOP_GROUPS) \
	  -Wno-PINNOTFOUND \
	  $(call tb_defines,default) -f $(GATE_UNITS_BUILD)/rtl.f \
	  $(addprefix $(GATE_UNITS_BUILD)/,$(addsuffix .v,$(GATE_UNITS))) $(GATE_MODELS) \
	  $(if $(filter vendor,$(GATE_FORM)),$(GATE_VENDOR_CELLS)) $(TB_SRC) \
	  -Mdir $(GATE_UNITS_BUILD)/obj -o ../Vtb_top > $(GATE_UNITS_BUILD)/build.log 2>&1 \
	  || { tail -40 $(GATE_UNITS_BUILD)/build.log; exit 1; }
	@grep -E "Maximum resident|Elapsed" $(GATE_UNITS_BUILD)/build.log
	$(PYTHON) $(REPO)/dv/tests/rh_run.py --case $(GATE_CASE) --cfg default \
	  --build $(GATE_UNITS_BUILD) --jobs 1 --timeout 7200
