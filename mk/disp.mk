# ============================================================================
# disp.mk : dispatcher unit test
# ============================================================================

DISP_BUILD := $(BUILD)/disp
DISP_RTL   := rtl/lib/el_fifo.v rtl/lib/el_rr_arb.v rtl/lib/el_ram_1r1w.v rtl/disp/el_disp_free.v \
              rtl/disp/el_disp_track.v rtl/disp/el_disp_stage.v rtl/disp/el_disp.v
DISP_CHK   := dv/checkers/el_disp_free_chk.sv dv/checkers/el_disp_chk.sv

.PHONY: test-disp-affinity
test-disp-affinity: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+3

$(DISP_BUILD)/Vtb_el_disp: $(DISP_RTL) $(DISP_CHK) rtl/include/el_disp_defs.vh \
                          rtl/include/el_defs.vh dv/unit/disp/tb_el_disp.sv mk/disp.mk
	mkdir -p $(DISP_BUILD)
	$(VERILATOR) --binary --timing --assert -Wall -j 3 -Irtl/include --Mdir $(DISP_BUILD) \
	  --timescale 1ns/1ps --top-module tb_el_disp $(DISP_RTL) $(DISP_CHK) dv/unit/disp/tb_el_disp.sv

.PHONY: test-disp-hot
test-disp-hot: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+4 +hot

# Two replace loads of slot 0 under running jobs and resident streams
.PHONY: test-disp-replace
test-disp-replace: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+5 +replace

# A drain of slot 0 from the cycle after the first range is taken. Seed 1
# takes the range from the intake in the drain's first cycle, which gen_busy
# must cover although no job of the slot runs yet.
.PHONY: test-disp-drain-first
test-disp-drain-first: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+1 +drain_first

# Six heavy flows and 120 light ones: every engine must stay busy
.PHONY: test-disp-balance
test-disp-balance: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+6 +balance

# Balance on further seeds; seed 19 gives the lowest figure of seeds 1 to 24
.PHONY: test-disp-balance-9 test-disp-balance-19
test-disp-balance-9 test-disp-balance-19: test-disp-balance-%: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+$* +balance

# Balance at seeds 1 to 24, one figure a seed
DISP_BALANCE_SEEDS := $(shell seq 1 24)

.PHONY: test-disp-balance-seeds
test-disp-balance-seeds: $(DISP_BUILD)/Vtb_el_disp
	@status=0; for seed in $(DISP_BALANCE_SEEDS); do \
	  $(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+$$seed +balance \
	    > $(DISP_BUILD)/balance_seed$$seed.log 2>&1 || status=1; \
	  echo "balance, seed $$seed: $$(grep -o 'least busy engine.*' $(DISP_BUILD)/balance_seed$$seed.log), \
	    $$(grep -o '^PASS\|^FAIL' $(DISP_BUILD)/balance_seed$$seed.log | head -1)"; \
	done; exit $$status

# Affinity traffic on further seeds, which met leaves of an older connection
.PHONY: test-disp-affinity-8 test-disp-affinity-12 test-disp-affinity-14
test-disp-affinity-8 test-disp-affinity-12 test-disp-affinity-14: test-disp-affinity-%: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+$*

# A new connection on one packet in four. Seed 11 meets a leave of the old
# connection after one of the new; seed 5 meets a read while a state write
# waits behind an unpin.
.PHONY: test-disp-epochs test-disp-epochs-read
test-disp-epochs: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+11 +epochs

test-disp-epochs-read: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+5 +epochs

# Split packets whose flow holds nothing between head and tail, so the
# tail may be bound to another engine than the head
.PHONY: test-disp-split-idle
test-disp-split-idle: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+7 +split_idle

# A reset while jobs run and flows hold engines, then traffic on the same handles
.PHONY: test-disp-reset
test-disp-reset: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+8 +reset_mid

TESTS += disp-affinity disp-hot disp-replace disp-balance disp-balance-9 disp-balance-19 disp-affinity-8 disp-affinity-12 \
         disp-affinity-14 disp-epochs disp-epochs-read disp-drain-first \
         disp-split-idle disp-reset

# A flow idle through eight replace loads of its slot, with other flows
# running under every image, must start its next jobs from the start state
.PHONY: test-disp-replace-idle
test-disp-replace-idle: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+9 +idle_loads

# Traffic under all 64 image numbers of slot 0 while its flows stay live:
# the next replace waits until the slot holds no flow
.PHONY: test-disp-replace-full
test-disp-replace-full: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+10 +image_numbers

TESTS += disp-replace-idle disp-replace-full

# One flow sends 45 ranges of 1,460 bytes back to back among fifteen light
# flows: the light flows must be scanned at their offered rate meanwhile
.PHONY: test-disp-burst
test-disp-burst: $(DISP_BUILD)/Vtb_el_disp
	$(DISP_BUILD)/Vtb_el_disp +verilator+rand+reset+2 +verilator+seed+12 +burst

TESTS += disp-burst
