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
