# deliberate test bugs, one per table row, each applied to its own copy of the repository
MUTANT_JOBS ?= $(shell n=$$(nproc 2>/dev/null || echo 2); echo $$(( n > 3 ? n / 2 : 1 )))
# wall-clock seconds per row; a row cut by it fails
MUTANT_TIMEOUT ?= 2700

.PHONY: mutants
mutants:
	@mkdir -p $(BUILD)/mutants
	MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) $(REPO)/dv/mutants/run.sh $(BUILD)/mutants/results.tsv
	$(PYTHON) $(REPO)/dv/mutants/report.py $(REPO)/dv/mutants/mutants.tsv \
	  $(BUILD)/mutants/results.tsv $(REPO)/dv/mutants/waivers.tsv $(REPO)/dv/unit/known_issues.txt
