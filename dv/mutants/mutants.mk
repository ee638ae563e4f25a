# ============================================================================
# mutants.mk
# Mutation run over the drawn table
# ============================================================================

MUTANT_JOBS ?= 2

.PHONY: mutants mutants-draw

mutants:
	python3 dv/mutants/run.py --build $(abspath $(BUILD))/mutants --jobs $(MUTANT_JOBS)

# Appends rows from the committed tree until the table holds 30 again
mutants-draw:
	rm -rf $(BUILD)/mutants/head
	mkdir -p $(BUILD)/mutants/head
	git archive HEAD rtl | tar -x -C $(BUILD)/mutants/head
	python3 dv/mutants/draw.py --source $(BUILD)/mutants/head
