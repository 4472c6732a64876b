# ============================================================================
# tb.mk : testbench self-tests and top-level tests
# ============================================================================

TB_BUILD     := $(BUILD)/tb
TB_SEED      ?= 1
TB_FLAGS     := --binary --timing --assert -Wall -j 4 --x-assign unique --x-initial unique \
                --timescale 1ns/1ps \
                -Idv/tb -Idv/model -Idv/top
TB_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(TB_SEED)
TB_IF        := dv/tb/el_clock_if.sv dv/tb/el_axis_if.sv dv/tb/el_axi_if.sv dv/tb/el_apb_if.sv
TB_PKG       := dv/tb/el_tb_pkg.sv
TB_SOURCES   := $(wildcard dv/tb/*.sv dv/tb/*.svh)

# ----------------------------------------------------------------------------
# Component self-tests
# ----------------------------------------------------------------------------

TB_SELFTESTS := axis dram apb
TB_ARGS_axis := +frame_file=dv/tests/cases/traces/inorder.hex

define tb_selftest
$(TB_BUILD)/selftest_$(1)/sim: $(TB_SOURCES) dv/top/el_selftest_$(1).sv
	$(VERILATOR) $(TB_FLAGS) --top-module el_selftest_$(1) --Mdir $(TB_BUILD)/selftest_$(1) \
	  -o sim $(TB_IF) $(TB_PKG) dv/top/el_selftest_$(1).sv

.PHONY: test-tb-$(1)
test-tb-$(1): $(TB_BUILD)/selftest_$(1)/sim
	$(TB_BUILD)/selftest_$(1)/sim $(TB_RUN_FLAGS) $(TB_ARGS_$(1))
endef

$(foreach name,$(TB_SELFTESTS),$(eval $(call tb_selftest,$(name))))

TESTS += $(addprefix tb-,$(TB_SELFTESTS))

# ----------------------------------------------------------------------------
# Reference model against Python re
# ----------------------------------------------------------------------------

TB_CASES    := dv/tests/cases/traces
TB_RULES    := $(TB_BUILD)/rules_basic/actions.hex
TB_MODEL    := $(wildcard dv/model/*.sv dv/model/*.svh)
TB_MODEL_TESTS := inorder span3

$(TB_RULES): $(TB_CASES)/basic.rules $(wildcard dv/rulec/*.py)
	$(PYTHON) dv/rulec/rulec.py --out $(TB_BUILD)/rules_basic --dfas 2 $<

$(TB_BUILD)/%.matches: $(TB_CASES)/%.pcap $(TB_CASES)/basic.rules dv/traces/expect_matches.py
	@mkdir -p $(TB_BUILD)
	$(PYTHON) dv/traces/expect_matches.py $< $(TB_CASES)/basic.rules --out $@

$(TB_BUILD)/selftest_model/sim: $(TB_SOURCES) $(TB_MODEL) dv/top/el_selftest_model.sv
	$(VERILATOR) $(TB_FLAGS) --top-module el_selftest_model --Mdir $(TB_BUILD)/selftest_model \
	  -o sim $(TB_IF) $(TB_PKG) dv/model/el_model_pkg.sv dv/top/el_selftest_model.sv

define tb_model_test
.PHONY: test-tb-model-$(1)
test-tb-model-$(1): $(TB_BUILD)/selftest_model/sim $(TB_RULES) $(TB_BUILD)/$(1).matches
	$(TB_BUILD)/selftest_model/sim $(TB_RUN_FLAGS) +rules=$(TB_BUILD)/rules_basic +dfas=2 \
	  +frames=$(TB_CASES)/$(1).hex +matches=$(TB_BUILD)/$(1).matches
endef

$(foreach name,$(TB_MODEL_TESTS),$(eval $(call tb_model_test,$(name))))

TESTS += $(addprefix tb-model-,$(TB_MODEL_TESTS))

# ----------------------------------------------------------------------------
# Top-level tests
# ----------------------------------------------------------------------------

TB_TOP_SOURCES := $(TB_IF) $(TB_PKG) dv/model/el_model_pkg.sv dv/tb/el_top_chk.sv \
                  dv/top/el_tb_top.sv
TB_GEN         := $(PYTHON) dv/traces/gen_traces.py --no-pcap

TB_TOP_RTL     := rtl/el_top.f $(wildcard rtl/*.f rtl/*/*.v rtl/include/*.vh)

$(TB_BUILD)/top/sim: $(TB_SOURCES) $(TB_MODEL) dv/top/el_tb_top.sv $(TB_TOP_RTL)
	mkdir -p $(TB_BUILD)/top
	$(VERILATOR) $(TB_FLAGS) --top-module el_tb_top --Mdir $(TB_BUILD)/top -o sim \
	  -f rtl/el_top.f $(TB_TOP_SOURCES)

$(TB_BUILD)/rules_one/actions.hex: $(TB_CASES)/basic.rules
	$(PYTHON) dv/rulec/rulec.py --out $(TB_BUILD)/rules_one --dfas 1 $<

$(TB_BUILD)/rules_four/actions.hex: $(TB_CASES)/basic.rules
	$(PYTHON) dv/rulec/rulec.py --out $(TB_BUILD)/rules_four --dfas 4 $<

$(TB_BUILD)/cache.hex: dv/traces/gen_traces.py
	@mkdir -p $(TB_BUILD)
	$(TB_GEN) --out $(TB_BUILD)/cache --seed 11 --flows 2600 --udp 0.2 --bytes 300 \
	  --segment-low 100 --segment-high 300 --patterns attack ab12cd --matches 1 --span 2

$(TB_BUILD)/target.hex: dv/traces/gen_traces.py
	@mkdir -p $(TB_BUILD)
	$(TB_GEN) --out $(TB_BUILD)/target --seed 12 --mix --flows 4096 --frames 12000 --ipv6 0.3 \
	  --vlans 0

TB_TOP := $(TB_BUILD)/top/sim $(TB_RUN_FLAGS)

.PHONY: test-top-inorder test-top-span3 test-top-blocked test-top-cache test-top-reset \
        test-top-target1 test-top-target2

test-top-inorder: $(TB_BUILD)/top/sim $(TB_RULES)
	$(TB_TOP) +test=trace +frames=$(TB_CASES)/inorder.hex

test-top-span3: $(TB_BUILD)/top/sim $(TB_RULES)
	$(TB_TOP) +test=trace +frames=$(TB_CASES)/span3.hex

test-top-blocked: $(TB_BUILD)/top/sim $(TB_RULES)
	$(TB_TOP) +test=trace +frames=$(TB_CASES)/blocked.hex

test-top-cache: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cache.hex
	$(TB_TOP) +test=trace +frames=$(TB_BUILD)/cache.hex +limit=8000000

test-top-reset: $(TB_BUILD)/top/sim $(TB_RULES)
	$(TB_TOP) +test=reset +frames=$(TB_CASES)/inorder.hex

test-top-target1: $(TB_BUILD)/top/sim $(TB_BUILD)/rules_one/actions.hex $(TB_BUILD)/target.hex
	$(TB_TOP) +test=target1 +rules=$(TB_BUILD)/rules_one +dfas=1 +frames=$(TB_BUILD)/target.hex \
	  +window=200000 +limit=2000000

test-top-target2: $(TB_BUILD)/top/sim $(TB_BUILD)/rules_four/actions.hex $(TB_BUILD)/target.hex
	$(TB_TOP) +test=target2 +rules=$(TB_BUILD)/rules_four +dfas=4 +frames=$(TB_BUILD)/target.hex \
	  +window=20000 +limit=2000000

TB_TOP_TESTS := top-inorder top-span3 top-blocked top-cache top-reset top-target1 top-target2
TESTS += $(TB_TOP_TESTS)

# Top-level tests still failing stay known failures.
TB_TOP_PASSING := top-inorder top-span3 top-blocked top-cache top-reset
XFAIL += $(filter-out $(TB_TOP_PASSING),$(TB_TOP_TESTS))
