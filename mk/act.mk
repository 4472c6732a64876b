# ============================================================================
# act.mk : actions and verdicts unit test
# ============================================================================

ACT_BUILD := $(BUILD)/act
ACT_RTL   := rtl/lib/el_fifo.v rtl/lib/el_ram_sp.v rtl/lib/el_ram_1r1w.v rtl/act/el_act.v
ACT_DV    := dv/checkers/el_hs_chk.sv dv/checkers/el_act_chk.sv dv/unit/act/tb_el_act.sv
ACT_SEEDS := 1 2 3 4 6 7 8 9

.PHONY: test-act-verdict test-act-seeds test-act-reset
test-act-verdict: $(ACT_BUILD)/Vtb_el_act
	$(ACT_BUILD)/Vtb_el_act +verilator+rand+reset+2 +verilator+seed+5

test-act-reset: $(ACT_BUILD)/Vtb_el_act
	$(ACT_BUILD)/Vtb_el_act +verilator+rand+reset+2 +verilator+seed+5 +reset_mid

# RAM contents start random, so heads that name no group are met on every seed
test-act-seeds: $(ACT_BUILD)/Vtb_el_act
	for seed in $(ACT_SEEDS); do \
	  $(ACT_BUILD)/Vtb_el_act +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done

$(ACT_BUILD)/Vtb_el_act: $(ACT_RTL) rtl/include/el_act_defs.vh rtl/include/el_disp_defs.vh \
                      rtl/include/el_defs.vh $(ACT_DV) mk/act.mk
	mkdir -p $(ACT_BUILD)
	$(VERILATOR) --binary --timing --assert -Wall -j 2 --x-assign unique --x-initial unique \
	  -Irtl/include --Mdir $(ACT_BUILD) --timescale 1ns/1ps --top-module tb_el_act \
	  $(ACT_RTL) $(ACT_DV)

TESTS += act-verdict act-seeds act-reset

# ----------------------------------------------------------------------------
# Drop records through the context store
# ----------------------------------------------------------------------------
ACT_CTX_RTL := rtl/lib/el_fifo.v rtl/lib/el_ram_sp.v rtl/lib/el_ram_1r1w.v rtl/lib/el_rr_arb.v \
               rtl/act/el_act.v rtl/fcache/el_fcache_ctx.v
ACT_CTX_DV  := dv/checkers/el_hs_chk.sv dv/checkers/el_act_chk.sv dv/unit/act/tb_el_act_ctx.sv

.PHONY: test-act-record
test-act-record: $(ACT_BUILD)/ctx/Vtb_el_act_ctx
	$(ACT_BUILD)/ctx/Vtb_el_act_ctx +verilator+rand+reset+2 +verilator+seed+7

$(ACT_BUILD)/ctx/Vtb_el_act_ctx: $(ACT_CTX_RTL) $(ACT_CTX_DV) $(wildcard rtl/include/*.vh) mk/act.mk
	mkdir -p $(ACT_BUILD)/ctx
	$(VERILATOR) --binary --timing --assert -Wall -j 2 --x-assign unique --x-initial unique \
	  -Irtl/include --Mdir $(ACT_BUILD)/ctx --timescale 1ns/1ps --top-module tb_el_act_ctx \
	  $(ACT_CTX_RTL) $(ACT_CTX_DV)

TESTS += act-record

# ----------------------------------------------------------------------------
# Drop records at the top level
# ----------------------------------------------------------------------------
# This file is read before tb.mk, so prerequisites name the top-level build
# folder directly; recipes expand the tb.mk variables when they run.
.PHONY: test-top-ruledrop test-top-epoch test-top-blockqueue
test-top-ruledrop: $(BUILD)/tb/top/sim $(BUILD)/tb/rules_basic/actions.hex \
                   $(BUILD)/tb/cases/ruledrop.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/ruledrop.hex +after0=drain

test-top-epoch: $(BUILD)/tb/top/sim $(BUILD)/tb/rules_basic/actions.hex $(BUILD)/tb/cases/epoch.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/epoch.hex +after0=drain

# Fails until el_disp sends the done records of one flow in order
test-top-blockqueue: $(BUILD)/tb/top/sim $(BUILD)/tb/rules_basic/actions.hex \
                     $(BUILD)/tb/cases/blockqueue.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/blockqueue.hex +after0=drain

TESTS += top-ruledrop top-epoch top-blockqueue
