REPO ?= $(CURDIR)

FORMAL_BUILD := $(REPO)/build/formal
FORMAL_DIR := $(REPO)/formal
FORMAL_SBY ?= sby
FORMAL_VERILATOR ?= verilator
# per run, on a two-core machine that runs other targets beside it; a run cut by the limit fails
FORMAL_TIMEOUT ?= 1200
FORMAL_JOBS ?= $(shell n=$$(nproc 2>/dev/null || echo 2); echo $$(( n > 1 ? n / 2 : 1 )))

# proof runs as directory:file:task
FORMAL_RUNS := \
  node:node.sby:order \
  node:node.sby:select \
  node:node.sby:count \
  node:node.sby:network \
  node:node.sby:cover \
  untied:untied.sby:order \
  untied:untied.sby:count \
  untied:untied.sby:cover \
  refill:refill.sby:prove \
  refill:refill.sby:cover

FORMAL_SVA_SRC := \
  rtl/common/rh_pkg.sv \
  rtl/common/rh_fifo.sv \
  rtl/common/rh_gated_reg.sv \
  rtl/mtree/rh_mtree_select.sv \
  rtl/mtree/rh_mtree_network.sv \
  rtl/common/rh_fifo_gated.sv \
  rtl/mtree/rh_mtree_window.sv \
  rtl/mtree/rh_mtree_node.sv \
  rtl/fetch/rh_fetch_sched.sv \
  formal/node/rh_mtree_node_props.sv \
  formal/refill/rh_fetch_issue_model.sv \
  formal/refill/rh_fetch_sched_books.sv \
  formal/refill/rh_fetch_sched_props.sv \
  formal/sva/tb_rh_formal_props.sv

.PHONY: formal formal-proofs formal-sva

formal: formal-proofs formal-sva

# one run given as directory:file:task
define FORMAL_ONE
run=$$1; dir=$${run%%:*}; rest=$${run#*:}; file=$${rest%%:*}; task=$${rest#*:}
work=$(FORMAL_BUILD)/$${dir}_$${task}
start=$$(date +%s)
( cd $(FORMAL_DIR)/$$dir && timeout $(FORMAL_TIMEOUT) $(FORMAL_SBY) -f -d $$work $$file $$task ) \
  > $(FORMAL_BUILD)/$${dir}_$${task}.log 2>&1
result=$$(awk '{print $$1}' $$work/status 2>/dev/null)
echo "formal: $$dir $$task $${result:-NO-RESULT} in $$(( $$(date +%s) - start )) s"
endef
export FORMAL_ONE

# runs go side by side, one solver each; every run must end with PASS in its status file, and a
# missing tool, an error, a time-out or an undecided proof fails the target
formal-proofs:
	@command -v $(FORMAL_SBY) >/dev/null || { echo "formal: $(FORMAL_SBY) not found"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@printf '%s\n' $(FORMAL_RUNS) | xargs -P $(FORMAL_JOBS) -I{} sh -c "$$FORMAL_ONE" sh {} \
	  | tee $(FORMAL_BUILD)/results.txt
	@runs=$$(printf '%s\n' $(FORMAL_RUNS) | wc -l); \
	passed=$$(grep -c ' PASS in ' $(FORMAL_BUILD)/results.txt); \
	echo "formal: $$passed of $$runs runs passed"; [ "$$passed" -eq "$$runs" ]

formal-sva:
	@command -v $(FORMAL_VERILATOR) >/dev/null || { echo "formal: $(FORMAL_VERILATOR) not found"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)/sva
	cd $(REPO) && $(FORMAL_VERILATOR) --binary --timing --assert -Wno-lint -Wno-style -j $(FORMAL_JOBS) \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  --Mdir $(FORMAL_BUILD)/sva/obj --top-module tb_rh_formal_props $(FORMAL_SVA_SRC) \
	  > $(FORMAL_BUILD)/sva/build.log 2>&1 || { cat $(FORMAL_BUILD)/sva/build.log; exit 1; }
	$(FORMAL_BUILD)/sva/obj/Vtb_rh_formal_props | tee $(FORMAL_BUILD)/sva/run.log
	@grep -q "tb_rh_formal_props: PASS" $(FORMAL_BUILD)/sva/run.log

# induction on the node proof with the tie model, kept out of make formal because its induction
# step does not close yet (see the known issues)
.PHONY: formal-induct
formal-induct:
	@mkdir -p $(FORMAL_BUILD)
	@sh -c "$$FORMAL_ONE" sh node:node.sby:induct
	@grep -q '^PASS' $(FORMAL_BUILD)/node_induct/status
