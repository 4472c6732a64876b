# ============================================================================
# rulec.mk : rule compiler tests and rule images
# ============================================================================

RULEC_DIR    := dv/rulec
RULEC_BUILD  := $(BUILD)/rulec
RULEC_CASES  := dv/tests/cases/rules

.PHONY: test-rulec rulec-images

test-rulec:
	@mkdir -p $(RULEC_BUILD)
	$(PYTHON) $(RULEC_DIR)/test_rulec.py
	$(PYTHON) $(RULEC_DIR)/rulec.py $(RULEC_CASES)/basic.rules --out $(RULEC_BUILD)/basic --dfas 2
	$(PYTHON) $(RULEC_DIR)/rulec.py $(RULEC_CASES)/throughput.rules --out $(RULEC_BUILD)/throughput --dfas 1
	! $(PYTHON) $(RULEC_DIR)/rulec.py $(RULEC_CASES)/region_overflow.rules --out $(RULEC_BUILD)/region_overflow
	@echo "test-rulec: outputs PASS"

rulec-images:
	$(PYTHON) $(RULEC_DIR)/rulec.py $(RULEC_CASES)/basic.rules --out $(RULEC_BUILD)/basic --dfas 2
	$(PYTHON) $(RULEC_DIR)/rulec.py $(RULEC_CASES)/throughput.rules --out $(RULEC_BUILD)/throughput --dfas 1
	$(PYTHON) $(RULEC_DIR)/rulec.py $(RULEC_CASES)/throughput.rules --out $(RULEC_BUILD)/throughput4 --dfas 4

TESTS += rulec
