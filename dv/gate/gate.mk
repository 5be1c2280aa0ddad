# gate-level simulation of the synthesized FAN_IN 8, LANES 2 build (make synth-small first),
# outside the per-landing CI
GATE_BUILD := $(BUILD)/gate
GATE_NETLIST ?= $(BUILD)/syn/top_small/results/asap7/top_small/base/1_2_yosys.v
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_MODELS := $(REPO)/syn/models/fakeregfile_128x64.sv
GATE_CASE ?= odd_counts

.PHONY: gate gate-reset gate-top gate-inputs

gate: gate-reset gate-top

# a check that cannot find its netlist or cell models fails
gate-inputs:
	@test -f $(GATE_NETLIST) || { echo "FAIL gate: no netlist $(GATE_NETLIST)"; exit 1; }
	@test -n "$(wildcard $(GATE_CELL_DIR)/*RVT*.v)" || { echo "FAIL gate: no cell models"; exit 1; }

# every flop starts at X in Icarus, and the control outputs must be known through reset
gate-reset: gate-inputs
	@mkdir -p $(GATE_BUILD)
	iverilog -g2012 -o $(GATE_BUILD)/reset.vvp -s tb_gate_reset $(REPO)/dv/gate/tb_gate_reset.sv \
	  $(GATE_NETLIST) $(GATE_MODELS) $(GATE_CELLS) > $(GATE_BUILD)/reset.build.log 2>&1 \
	  || { tail -20 $(GATE_BUILD)/reset.build.log; exit 1; }
	vvp -n $(GATE_BUILD)/reset.vvp > $(GATE_BUILD)/reset.log 2>&1; tail -5 $(GATE_BUILD)/reset.log
	@grep -q "^PASS tb_gate_reset" $(GATE_BUILD)/reset.log

# one top-level case through the netlist, with rh_top replaced by its gate-level stand-in
gate-top: gate-inputs
	@mkdir -p $(GATE_BUILD)/top
	cd $(REPO) && $(VERILATOR) $(TB_FLAGS) -Wno-SPECIFYIGN $(call tb_defines,small) \
	  rtl/common/rh_pkg.sv dv/gate/rh_top_gate.sv $(GATE_NETLIST) $(GATE_MODELS) $(GATE_CELLS) \
	  $(TB_SRC) -Mdir $(GATE_BUILD)/top/obj -o ../Vtb_top > $(GATE_BUILD)/top.build.log 2>&1 \
	  || { tail -40 $(GATE_BUILD)/top.build.log; exit 1; }
	$(PYTHON) $(REPO)/dv/tests/rh_run.py --case $(GATE_CASE) --cfg small --build $(GATE_BUILD)/top \
	  --jobs 1 --timeout 7200
