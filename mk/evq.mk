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

# interrupt moderation against the model of interface 10.2: software clears
# IRQ_STATUS.EVENT and leaves records, RING_TAIL jumps, the ring empties
EVQ_IRQ_SEEDS := 21 22 23 24 25 26

EVQ_IRQ_ARGS_21 := +irq_threshold=5 +irq_holdoff=4 +tick_div=3
EVQ_IRQ_ARGS_22 := +irq_threshold=0 +irq_holdoff=2 +tick_div=1
EVQ_IRQ_ARGS_23 := +irq_threshold=12 +irq_holdoff=0 +tick_div=5
EVQ_IRQ_ARGS_24 := +irq_threshold=3 +irq_holdoff=7 +tick_div=2 +errors
EVQ_IRQ_ARGS_25 := +irq_threshold=9 +irq_holdoff=1 +tick_div=1
EVQ_IRQ_ARGS_26 := +irq_threshold=0 +irq_holdoff=2 +tick_div=2

define evq_irq_test
.PHONY: test-evq-irq-$(1)
test-evq-irq-$(1): $(EVQ_BUILD)/Vtb_el_evq
	$(EVQ_BUILD)/Vtb_el_evq +verilator+rand+reset+2 +verilator+seed+$(1) +irq +events=1500 \
	  $(EVQ_IRQ_ARGS_$(1))
endef

$(foreach seed,$(EVQ_IRQ_SEEDS),$(eval $(call evq_irq_test,$(seed))))

TESTS += $(addprefix evq-irq-,$(EVQ_IRQ_SEEDS))

# ----------------------------------------------------------------------------
# Planted faults for the interrupt checks
# ----------------------------------------------------------------------------
# Each fault is one line changed in a copy of el_evq.v under build/, never in
# rtl/. The unit tests of its EVQ_FAULT_SEEDS must fail on it with a message of
# their own checks, and so must test-top-irq-rearm (evq-fault-top-* in tb.mk).
EVQ_FAULTS          := restart threshold early
EVQ_FAULT_restart   := /evq_hold_fire  <= 1'b1;/{n;s/cfg_irq_holdoff;/16'hFFFF;/}
EVQ_FAULT_threshold := s/(evq_pending >= cfg_irq_threshold)/(evq_pending > cfg_irq_threshold)/
EVQ_FAULT_early     := s/(evq_hold_count <= 16'd1)/(evq_hold_count <= 16'd2)/
# threshold 0 of seed 26 disables the compare, and a holdoff of 0 or 1 tick
# (seed 23) is not shortened by the early fault
EVQ_FAULT_SEEDS_restart   := 21 23 24 26
EVQ_FAULT_SEEDS_threshold := 21 23 24
EVQ_FAULT_SEEDS_early     := 21 24 26

define evq_fault
$(EVQ_BUILD)/fault_$(1)/el_evq.v: rtl/evq/el_evq.v mk/evq.mk
	mkdir -p $$(@D)
	sed -e "$(EVQ_FAULT_$(1))" $$< > $$@
	test "$$$$(diff $$< $$@ | grep -c '^>')" = 1

$(EVQ_BUILD)/fault_$(1)/Vtb_el_evq: $(EVQ_BUILD)/fault_$(1)/el_evq.v dv/unit/evq/tb_el_evq.sv \
                                    rtl/lib/el_rr_arb.v $(EVQ_CHECKERS)
	$(VERILATOR) --binary --timing --assert -Wall -j 4 -Irtl/include --Mdir $$(@D) \
	  --timescale 1ns/1ps --top-module tb_el_evq rtl/lib/el_rr_arb.v $$< \
	  $(EVQ_CHECKERS) dv/unit/evq/tb_el_evq.sv

.PHONY: evq-fault-$(1)
evq-fault-$(1): $(EVQ_BUILD)/fault_$(1)/Vtb_el_evq
	$(foreach seed,$(EVQ_FAULT_SEEDS_$(1)),! $$< +verilator+rand+reset+2 +verilator+seed+$(seed) +irq \
	  +events=1500 $(EVQ_IRQ_ARGS_$(seed)) > $$(<D)/seed$(seed).txt && \
	  grep -m 2 "^FAIL" $$(<D)/seed$(seed).txt &&) true
endef

$(foreach fault,$(EVQ_FAULTS),$(eval $(call evq_fault,$(fault))))
