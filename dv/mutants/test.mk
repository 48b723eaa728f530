# Mutant runs over the table of deliberate test bugs

MUTANT_ARGS ?=

MUTANT_TARGETS += mutants-run

.PHONY: mutants-run mutants-draw mutants-prune

# Apply each row to a copy of the RTL under build/mutants and run its test target
mutants-run:
	@echo "mutants: running the rows of dv/mutants/mutants.tsv $(MUTANT_ARGS)"
	$(PYTHON) scripts/mutants.py run $(MUTANT_ARGS)

# Append rows for units with fewer than three
mutants-draw:
	$(PYTHON) scripts/mutants.py draw

# Drop rows whose last run did not build or whose line is gone
mutants-prune:
	$(PYTHON) scripts/mutants.py prune
