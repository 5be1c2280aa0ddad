# deliberate test bugs, one per table row, each applied to its own copy of the repository
MUTANT_JOBS ?= $(shell n=$$(nproc 2>/dev/null || echo 2); echo $$(( n > 3 ? n / 2 : 1 )))
# wall-clock seconds per row; a row cut by it fails
MUTANT_TIMEOUT ?= 2700
# a subset of the rows by id, all rows when empty
MUTANT_ROWS ?=

.PHONY: mutants
mutants:
	@mkdir -p $(BUILD)/mutants
	MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) MUTANT_ROWS="$(MUTANT_ROWS)" \
	  $(REPO)/dv/mutants/run.sh $(BUILD)/mutants/results.tsv
	MUTANT_ROWS="$(MUTANT_ROWS)" $(PYTHON) $(REPO)/dv/mutants/report.py $(REPO)/dv/mutants/mutants.tsv \
	  $(BUILD)/mutants/results.tsv $(REPO)/dv/mutants/waivers.tsv $(REPO)/dv/unit/known_issues.txt

# proof rows, each proving its row's mutant equivalent to the original line
eqy-M%:
	@mkdir -p $(BUILD)/mutants/proof
	$(REPO)/dv/mutants/equiv/prove.sh M$* $(BUILD)/mutants/proof/M$*

sby-M%:
	@mkdir -p $(BUILD)/mutants/proof
	$(REPO)/dv/mutants/equiv/prove.sh M$* $(BUILD)/mutants/proof/M$*
