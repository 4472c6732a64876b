# ============================================================================
# disp.mk : dispatcher unit test
# ============================================================================

DISP_BUILD := $(BUILD)/disp
DISP_RTL   := rtl/lib/el_fifo.v rtl/lib/el_rr_arb.v rtl/lib/el_ram_1r1w.v rtl/disp/el_disp_track.v \
              rtl/disp/el_disp.v

.PHONY: test-disp-affinity
test-disp-affinity: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+3

$(DISP_BUILD)/Vtb_el_disp: $(DISP_RTL) rtl/include/el_disp_defs.vh dv/unit/disp/tb_el_disp.sv mk/disp.mk
	mkdir -p $(DISP_BUILD)
	$(VERILATOR) --binary --timing --assert -Wall -j 3 -Irtl/include --Mdir $(DISP_BUILD) \
	  --timescale 1ns/1ps --top-module tb_el_disp $(DISP_RTL) dv/unit/disp/tb_el_disp.sv

.PHONY: test-disp-hot
test-disp-hot: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+4 +hot

# Two replace loads of slot 0 under running jobs and resident streams
.PHONY: test-disp-replace
test-disp-replace: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+5 +replace

# Six heavy flows and 120 light ones: every engine must stay busy
.PHONY: test-disp-balance
test-disp-balance: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+6 +balance

TESTS += disp-affinity disp-hot disp-replace disp-balance
