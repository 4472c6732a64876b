# ============================================================================
# pbuf.mk : packet buffer unit tests
# ============================================================================

PBUF_BUILD     := $(BUILD)/pbuf
PBUF_VERILATOR := $(VERILATOR) --binary --timing --assert -Wall -j 2 \
                  --timescale 1ns/1ps --x-assign unique --x-initial unique -Irtl/include
PBUF_SOURCES   := $(wildcard rtl/lib/*.v rtl/pbuf/*.v) rtl/include/el_pbuf_defs.vh \
                  rtl/include/el_defs.vh dv/checkers/el_hs_chk.sv dv/checkers/el_fifo_chk.sv \
                  dv/checkers/el_lib_bind.sv dv/checkers/el_pbuf_chk.sv \
                  dv/unit/pbuf/tb_el_pbuf.sv rtl/pbuf.f rtl/lib.f mk/pbuf.mk
PBUF_RUN       := $(PBUF_BUILD)/sim/Vtb_el_pbuf +verilator+rand+reset+2

$(PBUF_BUILD)/sim/Vtb_el_pbuf: $(PBUF_SOURCES)
	mkdir -p $(PBUF_BUILD)/sim
	$(PBUF_VERILATOR) --Mdir $(PBUF_BUILD)/sim --top-module tb_el_pbuf -f rtl/lib.f \
	    -f rtl/pbuf.f dv/checkers/el_hs_chk.sv dv/checkers/el_fifo_chk.sv \
	    dv/checkers/el_lib_bind.sv dv/checkers/el_pbuf_chk.sv dv/unit/pbuf/tb_el_pbuf.sv

# Same test over the ASAP7 macro models
$(PBUF_BUILD)/asap7/Vtb_el_pbuf: $(PBUF_SOURCES) $(wildcard rtl/lib/asap7/*.v)
	mkdir -p $(PBUF_BUILD)/asap7
	$(PBUF_VERILATOR) --Mdir $(PBUF_BUILD)/asap7 --top-module tb_el_pbuf +define+EL_ASAP7 \
	    -f rtl/lib/asap7/macros.f -f rtl/lib/asap7/models.f -f rtl/lib.f \
	    -f rtl/pbuf.f dv/checkers/el_hs_chk.sv dv/checkers/el_fifo_chk.sv \
	    dv/checkers/el_lib_bind.sv dv/checkers/el_pbuf_chk.sv dv/unit/pbuf/tb_el_pbuf.sv

.PHONY: test-pbuf-asap7
test-pbuf-asap7: $(PBUF_BUILD)/asap7/Vtb_el_pbuf
	$(PBUF_BUILD)/asap7/Vtb_el_pbuf +verilator+rand+reset+2 +verilator+seed+16 +mode=0 +frames=1000

TESTS += pbuf-asap7

# pbuf_test(name, run arguments)
define pbuf_test
.PHONY: test-pbuf-$(1)
test-pbuf-$(1): $(PBUF_BUILD)/sim/Vtb_el_pbuf
	$(PBUF_RUN) $(2)

TESTS += pbuf-$(1)
endef

$(eval $(call pbuf_test,random,+verilator+seed+11 +mode=0 +frames=1500))
$(eval $(call pbuf_test,full,+verilator+seed+12 +mode=1 +frames=700 +stall_from=200 +stall_to=30000))
$(eval $(call pbuf_test,block,+verilator+seed+13 +mode=2 +frames=3000 +flows=2 +block=25))
$(eval $(call pbuf_test,reset,+verilator+seed+14 +mode=0 +frames=600 +reset_at=3000))
$(eval $(call pbuf_test,fast,+verilator+seed+15 +mode=0 +frames=1500 +valid=100 +ready=100))
$(eval $(call pbuf_test,reuse,+verilator+seed+17 +mode=3 +frames=6000))
# Frames enqueued only after their flow's block frame has left the queue
$(eval $(call pbuf_test,late,+verilator+seed+18 +mode=4 +frames=1500 +flows=1))
# Held frames refused after a block frame that came behind them, and kept
# conflicts on both sides of a block
$(eval $(call pbuf_test,order,+verilator+seed+19 +mode=5 +frames=1600 +flows=1))
