# ============================================================================
# act.mk : actions and verdicts unit test
# ============================================================================

ACT_BUILD := $(BUILD)/act
ACT_RTL   := rtl/lib/el_fifo.v rtl/lib/el_ram_sp.v rtl/lib/el_ram_1r1w.v rtl/act/el_act.v

.PHONY: test-act-verdict
test-act-verdict: $(ACT_BUILD)/Vtb_el_act
	$(ACT_BUILD)/Vtb_el_act +verilator+rand+reset+2 +verilator+seed+5

$(ACT_BUILD)/Vtb_el_act: $(ACT_RTL) rtl/include/el_act_defs.vh rtl/include/el_disp_defs.vh \
                      dv/unit/act/tb_el_act.sv mk/act.mk
	mkdir -p $(ACT_BUILD)
	$(VERILATOR) --binary --timing --assert -Wall -j 2 -Irtl/include --Mdir $(ACT_BUILD) \
	  --timescale 1ns/1ps --top-module tb_el_act $(ACT_RTL) dv/unit/act/tb_el_act.sv

TESTS += act-verdict
