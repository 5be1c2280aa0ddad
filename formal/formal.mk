REPO ?= $(CURDIR)

FORMAL_BUILD := $(REPO)/build/formal
FORMAL_DIR := $(REPO)/formal
FORMAL_SBY ?= sby
FORMAL_VERILATOR ?= verilator
# the order proof takes about 100 s on an idle core and several times that beside a parallel CI
FORMAL_TIMEOUT ?= 1500

# proof runs as directory:file:task
FORMAL_RUNS := \
  node:node.sby:order \
  node:node.sby:count \
  node:node.sby:cover \
  refill:refill.sby:prove \
  refill:refill.sby:cover

FORMAL_SVA_SRC := \
  rtl/common/rh_pkg.sv \
  rtl/common/rh_fifo.sv \
  rtl/mtree/rh_mtree_select.sv \
  rtl/mtree/rh_mtree_network.sv \
  rtl/mtree/rh_mtree_window.sv \
  rtl/mtree/rh_mtree_node.sv \
  rtl/fetch/rh_fetch_sched.sv \
  formal/node/rh_mtree_node_props.sv \
  formal/refill/rh_fetch_sched_props.sv \
  formal/sva/tb_rh_formal_props.sv

.PHONY: formal formal-proofs formal-sva

formal: formal-proofs formal-sva

# every run must end with PASS in its status file; a missing tool, an error, a time-out or an
# undecided proof fails the target
formal-proofs:
	@command -v $(FORMAL_SBY) >/dev/null || { echo "formal: $(FORMAL_SBY) not found"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@fail=0; \
	for run in $(FORMAL_RUNS); do \
	  dir=$${run%%:*}; rest=$${run#*:}; file=$${rest%%:*}; task=$${rest#*:}; \
	  work=$(FORMAL_BUILD)/$${dir}_$${task}; \
	  start=$$(date +%s); \
	  ( cd $(FORMAL_DIR)/$$dir && timeout $(FORMAL_TIMEOUT) $(FORMAL_SBY) -f -d $$work $$file $$task ) \
	    > $(FORMAL_BUILD)/$${dir}_$${task}.log 2>&1; \
	  result=$$(cat $$work/status 2>/dev/null | awk '{print $$1}'); \
	  echo "formal: $$dir $$task $${result:-NO-RESULT} in $$(( $$(date +%s) - start )) s"; \
	  [ "$$result" = PASS ] || fail=1; \
	done; \
	exit $$fail

formal-sva:
	@command -v $(FORMAL_VERILATOR) >/dev/null || { echo "formal: $(FORMAL_VERILATOR) not found"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)/sva
	cd $(REPO) && $(FORMAL_VERILATOR) --binary --timing --assert -Wno-lint -Wno-style -j 2 \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  --Mdir $(FORMAL_BUILD)/sva/obj --top-module tb_rh_formal_props $(FORMAL_SVA_SRC) \
	  > $(FORMAL_BUILD)/sva/build.log 2>&1 || { cat $(FORMAL_BUILD)/sva/build.log; exit 1; }
	$(FORMAL_BUILD)/sva/obj/Vtb_rh_formal_props | tee $(FORMAL_BUILD)/sva/run.log
	@grep -q "tb_rh_formal_props: PASS" $(FORMAL_BUILD)/sva/run.log
