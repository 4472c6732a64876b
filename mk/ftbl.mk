# ============================================================================
# ftbl.mk : flow table unit tests
# ============================================================================

FTBL_BUILD     := $(BUILD)/ftbl
FTBL_VERILATOR := $(VERILATOR) --binary --timing --assert -Wall -j 3 -Irtl/include \
                  --timescale 1ns/1ps --x-assign unique --x-initial unique
FTBL_RUN_ARGS  := +verilator+rand+reset+2 +verilator+seed+7
FTBL_RTL       := $(shell cat rtl/lib.f) $(shell cat rtl/ftbl.f)
FTBL_DV        := dv/checkers/el_hs_chk.sv dv/checkers/el_fifo_chk.sv dv/checkers/el_lib_bind.sv \
                  dv/checkers/el_axi_chk.sv dv/checkers/el_ftbl_chk.sv dv/unit/ftbl/tb_el_ftbl.sv
FTBL_TESTS     := random delete_then_lookup writeback_delete_order writeback_strobe sweep kick_cached_victim kick_all_cached kick_free_victims kick_freed_root reset axi_errors kick_fill sweep_alias refused flood clear_retry insert_retry writeback_retry writeback_lost writeback_takeback quiesce hold_load lock_wait writeback_patterns lost_table lost_reuse lost_hold load_lock

.PHONY: $(addprefix test-ftbl-,$(subst _,-,$(FTBL_TESTS)))

$(FTBL_BUILD)/Vtb_el_ftbl: $(FTBL_RTL) $(FTBL_DV) rtl/include/el_ftbl_defs.vh rtl/include/el_defs.vh \
    rtl/ftbl.f mk/ftbl.mk
	mkdir -p $(FTBL_BUILD)
	$(FTBL_VERILATOR) --Mdir $(FTBL_BUILD) --top-module tb_el_ftbl $(FTBL_RTL) $(FTBL_DV)

define FTBL_TEST
test-ftbl-$(subst _,-,$(1)): $(FTBL_BUILD)/Vtb_el_ftbl
	$(FTBL_BUILD)/Vtb_el_ftbl $(FTBL_RUN_ARGS) +test=$(1)
endef
$(foreach test,$(FTBL_TESTS),$(eval $(call FTBL_TEST,$(test))))

TESTS += $(addprefix ftbl-,$(subst _,-,$(FTBL_TESTS)))

# Whole-design lint at the smallest and largest flow table; lint-verilator
# covers the default of 20
FTBL_LINT_FLOWS := 16 24

.PHONY: lint-flows $(addprefix lint-flows-,$(FTBL_LINT_FLOWS))

lint-flows: $(addprefix lint-flows-,$(FTBL_LINT_FLOWS))

$(addprefix lint-flows-,$(FTBL_LINT_FLOWS)): lint-flows-%:
	$(VERILATOR) --lint-only -Wall --top-module el_top -f $(TOP_F) -GFLOWS_LOG2=$*
