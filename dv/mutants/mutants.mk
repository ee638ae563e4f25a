# ============================================================================
# mutants.mk
# Mutation run over the drawn tables
# ============================================================================

MUTANT_JOBS ?= 2
MUTANT_ROWS ?=

.PHONY: mutants mutants-draw mutants-draw-areas mutants-head mutant-equiv

mutants:
	python3 dv/mutants/run.py --build $(abspath $(BUILD))/mutants --jobs $(MUTANT_JOBS) \
	  $(if $(MUTANT_ROWS),--only $(MUTANT_ROWS))

# Proves each row of equiv.tsv equivalent and its control fault not, outside
# CI because it takes a few minutes
mutant-equiv:
	python3 dv/mutants/equiv.py --build $(abspath $(BUILD))/mutant-equiv

mutants-head:
	rm -rf $(BUILD)/mutants/head
	mkdir -p $(BUILD)/mutants/head
	git archive HEAD rtl | tar -x -C $(BUILD)/mutants/head

# Appends rows from the committed tree until the table holds 30 again
mutants-draw: mutants-head
	python3 dv/mutants/draw.py --source $(BUILD)/mutants/head

# Appends rows to targeted.tsv until every area holds its quota again
mutants-draw-areas: mutants-head
	python3 dv/mutants/draw.py --source $(BUILD)/mutants/head --areas
