# ============================================================================
# tb.mk : testbench self-tests and top-level tests
# ============================================================================

TB_BUILD     := $(BUILD)/tb
TB_SEED      ?= 1
TB_FLAGS     := --binary --timing --assert -Wall -j 4 --x-assign unique --x-initial unique \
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
