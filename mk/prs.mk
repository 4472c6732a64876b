# ============================================================================
# prs.mk : parser and flow key unit tests
# ============================================================================

PRS_BUILD     := $(BUILD)/prs
PRS_VERILATOR := $(VERILATOR) --binary --timing --assert -Wall -j 4 -Irtl/include \
                 --timescale 1ns/1ps --x-assign unique --x-initial unique
PRS_RUN_ARGS  := +verilator+rand+reset+2 +verilator+seed+5
PRS_RTL       := rtl/lib/el_fifo.v rtl/lib/el_fifo_sram.v rtl/lib/el_ram_1r1w.v $(shell cat rtl/prs.f)
FKEY_RTL      := rtl/lib/el_ram_1r1w.v $(shell cat rtl/fkey.f)
FKEY_ASAP7    := +define+EL_ASAP7 -f rtl/lib/asap7/macros.f -f rtl/lib/asap7/models.f
PRS_CHECKERS  := dv/checkers/el_hs_chk.sv dv/checkers/el_fifo_chk.sv dv/checkers/el_lib_bind.sv \
                 dv/checkers/el_prs_chk.sv dv/checkers/el_prs_stage_chk.sv
FKEY_CHECKERS := dv/checkers/el_hs_chk.sv dv/checkers/el_fkey_chk.sv

.PHONY: test-prs-parse test-fkey-hash test-fkey-hash-asap7

test-prs-parse: $(PRS_BUILD)/parse/Vtb_el_prs
	$(PRS_BUILD)/parse/Vtb_el_prs $(PRS_RUN_ARGS)

$(PRS_BUILD)/parse/Vtb_el_prs: $(PRS_RTL) $(PRS_CHECKERS) rtl/include/el_prs_defs.vh \
    dv/unit/prs/tb_el_prs_pkg.sv dv/unit/prs/tb_el_prs.sv mk/prs.mk
	mkdir -p $(PRS_BUILD)/parse
	$(PRS_VERILATOR) --Mdir $(PRS_BUILD)/parse --top-module tb_el_prs $(PRS_RTL) \
	  $(PRS_CHECKERS) dv/unit/prs/tb_el_prs_pkg.sv dv/unit/prs/tb_el_prs.sv

test-fkey-hash: $(PRS_BUILD)/fkey/Vtb_el_fkey
	$(PRS_BUILD)/fkey/Vtb_el_fkey $(PRS_RUN_ARGS)

$(PRS_BUILD)/fkey/Vtb_el_fkey: $(FKEY_RTL) $(FKEY_CHECKERS) dv/unit/fkey/tb_el_fkey.sv mk/prs.mk
	mkdir -p $(PRS_BUILD)/fkey
	$(PRS_VERILATOR) --Mdir $(PRS_BUILD)/fkey --top-module tb_el_fkey $(FKEY_RTL) \
	  $(FKEY_CHECKERS) dv/unit/fkey/tb_el_fkey.sv

# Same test over the ASAP7 macro models
test-fkey-hash-asap7: $(PRS_BUILD)/fkey_asap7/Vtb_el_fkey
	$(PRS_BUILD)/fkey_asap7/Vtb_el_fkey $(PRS_RUN_ARGS)

$(PRS_BUILD)/fkey_asap7/Vtb_el_fkey: $(FKEY_RTL) $(FKEY_CHECKERS) $(wildcard rtl/lib/asap7/*.v) \
    dv/unit/fkey/tb_el_fkey.sv mk/prs.mk
	mkdir -p $(PRS_BUILD)/fkey_asap7
	$(PRS_VERILATOR) --Mdir $(PRS_BUILD)/fkey_asap7 --top-module tb_el_fkey $(FKEY_ASAP7) \
	  $(FKEY_RTL) $(FKEY_CHECKERS) dv/unit/fkey/tb_el_fkey.sv

TESTS += prs-parse fkey-hash fkey-hash-asap7

# IPv6 routing headers: final destination in the key and the pseudo-header
.PHONY: test-prs-route
test-prs-route: $(PRS_BUILD)/parse/Vtb_el_prs
	$(PRS_BUILD)/parse/Vtb_el_prs $(PRS_RUN_ARGS) +route

TESTS += prs-route

# IPv4 protocols 0, 43 and 60 are not walked as extension headers
.PHONY: test-prs-v4-ext
test-prs-v4-ext: $(PRS_BUILD)/parse/Vtb_el_prs
	$(PRS_BUILD)/parse/Vtb_el_prs $(PRS_RUN_ARGS) +v4ext

TESTS += prs-v4-ext
