REPO ?= $(CURDIR)
HOST_BUILD := $(REPO)/build/host
HOST_LANES := 2 4 8
# testbench code is not held to lint, the RTL is linted by lint-host
HOST_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -I$(REPO)/rtl/common
HOST_COMMON := $(addprefix $(REPO)/rtl/common/,rh_pkg.sv rh_fifo.sv rh_skid.sv rh_rr_arb.sv)
HOST_MUX := $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/common/rh_axi_mux.f))
HOST_RTL := $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/host/rh_host.f))
HOST_TB := $(REPO)/dv/unit/host

.PHONY: test-host lint-host elab-host

test-host: $(foreach l,$(HOST_LANES),host-mux-$(l) host-regs-$(l))

host-mux-%:
	@mkdir -p $(HOST_BUILD)/mux_$*
	verilator $(HOST_VFLAGS) -Mdir $(HOST_BUILD)/mux_$* -o sim -GLanes=$* \
	  --top-module tb_rh_axi_mux $(HOST_COMMON) $(HOST_MUX) $(HOST_TB)/tb_rh_axi_mux.sv
	$(HOST_BUILD)/mux_$*/sim | tee $(HOST_BUILD)/mux_$*.log
	@grep -q '^PASS' $(HOST_BUILD)/mux_$*.log

host-regs-%:
	@mkdir -p $(HOST_BUILD)/host_$*
	verilator $(HOST_VFLAGS) -Mdir $(HOST_BUILD)/host_$* -o sim -GLanes=$* \
	  --top-module tb_rh_host $(HOST_COMMON) $(HOST_RTL) $(HOST_TB)/tb_rh_host.sv
	$(HOST_BUILD)/host_$*/sim | tee $(HOST_BUILD)/host_$*.log
	@grep -q '^PASS' $(HOST_BUILD)/host_$*.log

lint-host:
	$(foreach l,$(HOST_LANES),verilator --lint-only -Wall -I$(REPO)/rtl/common \
	  $(HOST_TB)/host_lint.vlt $(HOST_COMMON) $(HOST_MUX) $(HOST_RTL) $(HOST_TB)/host_lint_top.sv \
	  --top-module host_lint_top -GLanes=$(l) &&) true
	slang -I$(REPO)/rtl/common $(HOST_COMMON) $(HOST_MUX) $(HOST_RTL) $(HOST_TB)/host_lint_top.sv \
	  --top host_lint_top

elab-host:
	yosys -q -p "read_slang -I$(REPO)/rtl/common -DSYNTHESIS $(HOST_COMMON) $(HOST_MUX) $(HOST_RTL) \
	  $(HOST_TB)/host_lint_top.sv --top host_lint_top; proc; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; check -assert"
