# ============================================================================
# evq.mk : event ring writer unit test
# ============================================================================

EVQ_BUILD := $(BUILD)/evq

.PHONY: test-evq-ring
test-evq-ring: $(EVQ_BUILD)/Vtb_el_evq
	$(EVQ_BUILD)/Vtb_el_evq +verilator+rand+reset+2 +verilator+seed+11

EVQ_CHECKERS := dv/checkers/el_evq_ring_chk.sv dv/checkers/el_evq_bind.sv

$(EVQ_BUILD)/Vtb_el_evq: rtl/evq/el_evq.v dv/unit/evq/tb_el_evq.sv rtl/lib/el_rr_arb.v $(EVQ_CHECKERS) \
                         mk/evq.mk
	mkdir -p $(EVQ_BUILD)
	$(VERILATOR) --binary --timing --assert -Wall -j 4 -Irtl/include --Mdir $(EVQ_BUILD) \
	  --timescale 1ns/1ps --top-module tb_el_evq rtl/lib/el_rr_arb.v rtl/evq/el_evq.v \
	  $(EVQ_CHECKERS) dv/unit/evq/tb_el_evq.sv

TESTS += evq-ring

# write responses with errors: lost records, head kept on the failed record
.PHONY: test-evq-axi-err
test-evq-axi-err: $(EVQ_BUILD)/Vtb_el_evq
	$(EVQ_BUILD)/Vtb_el_evq +verilator+rand+reset+2 +verilator+seed+12 +errors

TESTS += evq-axi-err
