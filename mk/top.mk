# ============================================================================
# top.mk : lint, elaboration and test entry points
# ============================================================================

TOP_F       := rtl/el_top.f
JOBS        ?= $(shell nproc)
LINT_DIR    := $(BUILD)/lint
ELAB_DIR    := $(BUILD)/elab

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --top-module el_top -f $(TOP_F)

.PHONY: lint lint-verilator lint-slang elab test regs

# The parts are independent and run side by side under make -j
lint: lint-verilator lint-slang lint-flows

lint-verilator:
	$(VERILATOR_LINT)

lint-slang:
	slang --top el_top -f $(TOP_F) --error-limit 50

# The dFA patch loop of el_dfa_patch runs 256 entries by 16 pairs, past the
# default unroll limit of the Yosys slang frontend.
elab:
	mkdir -p $(ELAB_DIR)
	yosys -q -l $(ELAB_DIR)/elab.log -p "read_slang --unroll-limit=16384 --top el_top -f $(TOP_F); \
	  hierarchy -check -top el_top; proc; flatten; opt_clean; \
	  check -assert -noinit -nolatches"
	@echo "elab: no latch, loop, undriven or multiply driven net"

test:
	@python3 scripts/run_tests.py "$(TESTS)" "$(XFAIL)" $(JOBS) $(BUILD)

regs:
	$(PYTHON) sw/gen_regs.py
