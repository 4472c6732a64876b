# ============================================================================
# coverage.mk : line, branch and cover point coverage of the CI tests
# ============================================================================

COVERAGE_BUILD   := $(BUILD)/coverage
COVERAGE_JOBS    ?= 3
COVERAGE_EXCLUDE := scripts/coverage_exclusions.txt

# Required tests only: the known failures stop on a hang or a mismatch, and the
# testbench self-tests and the rule compiler test hold no RTL.
COVERAGE_TESTS    = $(filter-out $(XFAIL) tb-% rulec,$(TESTS))

.PHONY: coverage coverage-report

coverage:
	scripts/coverage.sh "$(COVERAGE_TESTS)" $(COVERAGE_BUILD) $(COVERAGE_JOBS) "$(VERILATOR)"; \
	  status=$$?; \
	  $(MAKE) --no-print-directory coverage-report && exit $$status

coverage-report:
	$(PYTHON) scripts/coverage_report.py $(COVERAGE_BUILD)/merged.dat --exclude $(COVERAGE_EXCLUDE) \
	  --missed $(COVERAGE_BUILD)/missed.txt --holes doc/coverage.rst
