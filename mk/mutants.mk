# ============================================================================
# mutants.mk : one-line RTL mutants against the unit tests
# ============================================================================

MUTANTS     := $(PYTHON) scripts/mutants.py
MUTANT_IDS  ?=

.PHONY: mutants mutants-ci mutants-draw mutants-record

# Every row of the table, results written back into it
mutants:
	$(MUTANTS) run --record --ids "$(MUTANT_IDS)"

# Rows of units whose own tests pass on the unmutated tree
mutants-ci:
	$(MUTANTS) run --ci

# Results of the last run written into the table
mutants-record:
	$(MUTANTS) record

# Drop rows that did not build or lost their line, then refill each half
mutants-draw:
	$(MUTANTS) draw
