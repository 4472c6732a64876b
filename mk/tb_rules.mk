# ============================================================================
# tb_rules.mk : rule-generation and wide-rule top-level tests
# ============================================================================

TB_GEN_RULES := dv/tests/cases/rules
TB_RULEC     := $(PYTHON) dv/rulec/rulec.py --dfas

$(TB_BUILD)/top/sim: dv/top/el_tb_rules.svh

# ----------------------------------------------------------------------------
# Rule sets: A at word 0, B at 4096, C over A (replace) or at 8192 (normal)
# ----------------------------------------------------------------------------

$(TB_BUILD)/rules_gen_a/actions.hex: $(TB_GEN_RULES)/gen_a.rules $(wildcard dv/rulec/*.py)
	$(TB_RULEC) 2 --base 0 --gen 0 --out $(TB_BUILD)/rules_gen_a $<

$(TB_BUILD)/rules_gen_b/actions.hex: $(TB_GEN_RULES)/gen_b.rules $(wildcard dv/rulec/*.py)
	$(TB_RULEC) 2 --base 4096 --gen 1 --out $(TB_BUILD)/rules_gen_b $<

$(TB_BUILD)/rules_gen_c/actions.hex: $(TB_GEN_RULES)/gen_c.rules $(wildcard dv/rulec/*.py)
	$(TB_RULEC) 2 --base 0 --gen 0 --out $(TB_BUILD)/rules_gen_c $<

$(TB_BUILD)/rules_gen_c_high/actions.hex: $(TB_GEN_RULES)/gen_c.rules $(wildcard dv/rulec/*.py)
	$(TB_RULEC) 2 --base 8192 --gen 0 --out $(TB_BUILD)/rules_gen_c_high $<

$(TB_BUILD)/rules_wide4/actions.hex: $(TB_GEN_RULES)/throughput.rules $(wildcard dv/rulec/*.py)
	$(TB_RULEC) 4 --out $(TB_BUILD)/rules_wide4 $<

TB_GEN_SETS := $(TB_BUILD)/rules_gen_a/actions.hex $(TB_BUILD)/rules_gen_b/actions.hex

# ----------------------------------------------------------------------------
# Traces, one record file per phase
# ----------------------------------------------------------------------------

$(TB_BUILD)/swap_p0.hex: dv/traces/gen_swap.py
	@mkdir -p $(TB_BUILD)
	$(PYTHON) dv/traces/gen_swap.py --scenario swap --seed 21 --out $(TB_BUILD)/swap

$(TB_BUILD)/replace_p0.hex: dv/traces/gen_swap.py
	@mkdir -p $(TB_BUILD)
	$(PYTHON) dv/traces/gen_swap.py --scenario replace --seed 22 --out $(TB_BUILD)/replace

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

TB_GEN_TOP := $(TB_BUILD)/top/sim $(TB_RUN_FLAGS) +rules=$(TB_BUILD)/rules_gen_a +dfas=2 \
              +rules_b=$(TB_BUILD)/rules_gen_b

.PHONY: test-top-swap test-top-replace

test-top-swap: $(TB_BUILD)/top/sim $(TB_GEN_SETS) $(TB_BUILD)/rules_gen_c_high/actions.hex \
               $(TB_BUILD)/swap_p0.hex
	$(TB_GEN_TOP) +test=swap +rules_c=$(TB_BUILD)/rules_gen_c_high +frames=$(TB_BUILD)/swap \
	  +limit=3000000

test-top-replace: $(TB_BUILD)/top/sim $(TB_GEN_SETS) $(TB_BUILD)/rules_gen_c/actions.hex \
                  $(TB_BUILD)/replace_p0.hex
	$(TB_GEN_TOP) +test=replace +rules_c=$(TB_BUILD)/rules_gen_c +frames=$(TB_BUILD)/replace \
	  +limit=3000000

TESTS += top-swap top-replace


# ----------------------------------------------------------------------------
# Normal load into a slot whose last range is still queued
# ----------------------------------------------------------------------------

$(TB_BUILD)/top/sim: dv/top/el_tb_drain.svh

$(TB_BUILD)/drain_p0.hex: dv/traces/gen_drain.py dv/traces/gen_swap.py
	@mkdir -p $(TB_BUILD)
	$(PYTHON) dv/traces/gen_drain.py --seed 24 --out $(TB_BUILD)/drain

# A flow of set A ends behind a burst that holds the range intake, and set C
# is started into A's slot once GEN_FLOWS of the slot reads zero
.PHONY: test-top-drain
test-top-drain: $(TB_BUILD)/top/sim $(TB_GEN_SETS) $(TB_BUILD)/rules_gen_c_high/actions.hex \
                $(TB_BUILD)/drain_p0.hex
	$(TB_GEN_TOP) +test=drain +rules_c=$(TB_BUILD)/rules_gen_c_high +frames=$(TB_BUILD)/drain \
	  +limit=4000000

TESTS += top-drain
