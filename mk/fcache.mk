# ============================================================================
# fcache.mk : flow-context cache unit tests
# ============================================================================

FCACHE_BUILD     := $(BUILD)/fcache
FCACHE_VERILATOR := $(VERILATOR) --binary --timing --assert -Wall -j 3 --no-skip-identical \
                    --timescale 1ns/1ps --x-assign unique --x-initial unique -Irtl/include \
                    -Idv/unit/fcache
FCACHE_SOURCES   := $(wildcard rtl/lib/*.v rtl/fcache/*.v dv/unit/fcache/*) \
                    rtl/include/el_fcache_defs.vh rtl/include/el_ftbl_defs.vh \
                    rtl/include/el_defs.vh dv/checkers/el_hs_chk.sv dv/checkers/el_fifo_chk.sv \
                    dv/checkers/el_lib_bind.sv dv/checkers/el_fcache_chk.sv \
                    dv/checkers/el_fcache_epoch_chk.sv rtl/fcache.f rtl/lib.f mk/fcache.mk
FCACHE_RUN       := $(FCACHE_BUILD)/sim/Vtb_el_fcache +verilator+rand+reset+2

$(FCACHE_BUILD)/sim/Vtb_el_fcache: $(FCACHE_SOURCES)
	mkdir -p $(FCACHE_BUILD)/sim
	$(FCACHE_VERILATOR) --Mdir $(FCACHE_BUILD)/sim --top-module tb_el_fcache -f rtl/lib.f \
	    -f rtl/fcache.f dv/checkers/el_hs_chk.sv dv/checkers/el_fifo_chk.sv \
	    dv/checkers/el_lib_bind.sv dv/checkers/el_fcache_chk.sv dv/checkers/el_fcache_epoch_chk.sv \
	    dv/unit/fcache/tb_el_fcache.sv

# fcache_test(name, run arguments)
define fcache_test
.PHONY: test-fcache-$(1)
test-fcache-$(1): $(FCACHE_BUILD)/sim/Vtb_el_fcache
	$(FCACHE_RUN) $(2)

TESTS += fcache-$(1)
endef

$(eval $(call fcache_test,random,+verilator+seed+21 +test=random))
$(eval $(call fcache_test,hit_under_miss,+verilator+seed+22 +test=hit_under_miss))
$(eval $(call fcache_test,wait_list,+verilator+seed+23 +test=wait_list))
$(eval $(call fcache_test,victim,+verilator+seed+24 +test=victim))
$(eval $(call fcache_test,pinned,+verilator+seed+25 +test=pinned))
$(eval $(call fcache_test,park,+verilator+seed+26 +test=park))
$(eval $(call fcache_test,close,+verilator+seed+27 +test=close))
$(eval $(call fcache_test,fill_lookup,+verilator+seed+28 +test=fill_lookup))
$(eval $(call fcache_test,miss_entries,+verilator+seed+29 +test=miss_entries))
$(eval $(call fcache_test,sweep,+verilator+seed+30 +test=sweep))
$(eval $(call fcache_test,reset,+verilator+seed+31 +test=reset))

# Counterexamples of the flow-context ownership models
$(eval $(call fcache_test,unpark_in_flight,+verilator+seed+61 +test=unpark_in_flight))
$(eval $(call fcache_test,park_return_order,+verilator+seed+62 +test=park_return_order))
$(eval $(call fcache_test,fill_lookup_same_cycle,+verilator+seed+63 +test=fill_lookup_same_cycle))
$(eval $(call fcache_test,fill_lookup_back_to_back,+verilator+seed+64 +test=fill_lookup_back_to_back))
$(eval $(call fcache_test,hit_during_replay,+verilator+seed+65 +test=hit_during_replay))
$(eval $(call fcache_test,miss_entries_exhausted,+verilator+seed+66 +test=miss_entries_exhausted))
$(eval $(call fcache_test,evict_after_update,+verilator+seed+67 +test=evict_after_update))

# Refused lookups with records waiting, and write-backs of updated ways only
$(eval $(call fcache_test,refuse_list,+verilator+seed+32 +test=refuse_list))
$(eval $(call fcache_test,clean_evict,+verilator+seed+33 +test=clean_evict))

# DRAM error answers and refusals each fail the record whose lookup they answer, with its cause
$(eval $(call fcache_test,error_outcome,+verilator+seed+35 +test=error_outcome))

# Hold timeouts whatever the aging pace, and a quiesce of the resident sweep
$(eval $(call fcache_test,hold_rate0,+verilator+seed+36 +test=hold_rate0))
$(eval $(call fcache_test,hold_rate256,+verilator+seed+37 +test=hold_rate256))
$(eval $(call fcache_test,quiesce,+verilator+seed+38 +test=quiesce))

# Holding flows evicted by new flows: one timeout each within the bound, at
# either aging pace, after a return and a second eviction, and with 4,400
# holding flows, more than twice the ways, and no fill waiting for a hold
$(eval $(call fcache_test,hold_evict_rate0,+verilator+seed+39 +test=hold_evict_rate0))
$(eval $(call fcache_test,hold_evict_rate256,+verilator+seed+40 +test=hold_evict_rate256))
$(eval $(call fcache_test,hold_evict_return,+verilator+seed+41 +test=hold_evict_return))
$(eval $(call fcache_test,hold_evict_many,+verilator+seed+42 +test=hold_evict_many))

# The same while el_tcp takes a packet record only every 150 cycles for
# 50,000 cycles: the resident sweep keeps its pace and the timers start on time
$(eval $(call fcache_test,hold_evict_stall,+verilator+seed+45 +test=hold_evict_stall))

# Holding flows evicted, then back on chip where their holds end: no hold load
# names them two sweep passes later
$(eval $(call fcache_test,hold_evict_end,+verilator+seed+44 +test=hold_evict_end))

# One new flow per 8 cycles with dirty evictions over 140-cycle table answers
$(eval $(call fcache_test,line_rate,+verilator+seed+34 +test=line_rate))

# ============================================================================
# Off-chip hold timers alone
# ============================================================================

FCACHE_HOLD_RUN := $(FCACHE_BUILD)/hold/Vtb_el_fcache_hold +verilator+rand+reset+2

$(FCACHE_BUILD)/hold/Vtb_el_fcache_hold: $(FCACHE_SOURCES)
	mkdir -p $(FCACHE_BUILD)/hold
	$(FCACHE_VERILATOR) --Mdir $(FCACHE_BUILD)/hold --top-module tb_el_fcache_hold -f rtl/lib.f \
	    -f rtl/fcache.f dv/checkers/el_hs_chk.sv dv/checkers/el_fifo_chk.sv \
	    dv/checkers/el_lib_bind.sv dv/unit/fcache/tb_el_fcache_hold.sv

# Every entry taken by a holding victim while records keep coming: each hold
# load within one scan pass of falling due
.PHONY: test-fcache-hold_full
test-fcache-hold_full: $(FCACHE_BUILD)/hold/Vtb_el_fcache_hold
	$(FCACHE_HOLD_RUN) +verilator+seed+43

TESTS += fcache-hold_full

# ============================================================================
# Flow cache over the flow table and a DRAM of fixed latency
# ============================================================================

FCACHE_FTBL_SOURCES := $(FCACHE_SOURCES) $(wildcard rtl/ftbl/*.v) rtl/ftbl.f \
                       dv/checkers/el_ftbl_chk.sv
FCACHE_FTBL_RUN     := $(FCACHE_BUILD)/ftbl/Vtb_el_fcache_ftbl +verilator+rand+reset+2

$(FCACHE_BUILD)/ftbl/Vtb_el_fcache_ftbl: $(FCACHE_FTBL_SOURCES)
	mkdir -p $(FCACHE_BUILD)/ftbl
	$(FCACHE_VERILATOR) --Mdir $(FCACHE_BUILD)/ftbl --top-module tb_el_fcache_ftbl -f rtl/lib.f \
	    -f rtl/fcache.f -f rtl/ftbl.f dv/checkers/el_hs_chk.sv dv/checkers/el_fifo_chk.sv \
	    dv/checkers/el_lib_bind.sv dv/checkers/el_fcache_chk.sv dv/checkers/el_ftbl_chk.sv \
	    dv/unit/fcache/tb_el_fcache_ftbl.sv

# Evicted known flows, then new flows, one per minimum frame over a 60-cycle
# DRAM, every miss evicting a written context. The keys, and so the bucket
# collisions that hold the request queue, differ with the seed.
.PHONY: test-fcache-line_table
test-fcache-line_table: $(FCACHE_BUILD)/ftbl/Vtb_el_fcache_ftbl
	$(FCACHE_FTBL_RUN) +verilator+seed+36 +test=line_table
	$(FCACHE_FTBL_RUN) +verilator+seed+1 +test=line_table
	$(FCACHE_FTBL_RUN) +verilator+seed+7 +test=line_table

TESTS += fcache-line_table

# The same load over a DRAM whose channels are ready, and whose read bursts and
# write responses start, in 80% of the cycles, like the top-level DRAM model
.PHONY: test-fcache-line_table_ready
test-fcache-line_table_ready: $(FCACHE_BUILD)/ftbl/Vtb_el_fcache_ftbl
	$(FCACHE_FTBL_RUN) +verilator+seed+1 +test=line_table +ready=80
	$(FCACHE_FTBL_RUN) +verilator+seed+2 +test=line_table +ready=80
	$(FCACHE_FTBL_RUN) +verilator+seed+3 +test=line_table +ready=80

TESTS += fcache-line_table_ready

# Holding flows evicted by the flows between them, one hold per eight lookups
# and one per two, so that their timeouts fall due off chip faster than a
# hold load every 330 cycles: every hold ended through a hold load of the
# table within the bound of the interface specification
.PHONY: test-fcache-hold_table
test-fcache-hold_table: $(FCACHE_BUILD)/ftbl/Vtb_el_fcache_ftbl
	$(FCACHE_FTBL_RUN) +verilator+seed+45 +test=hold_table
	$(FCACHE_FTBL_RUN) +verilator+seed+46 +test=hold_table +holds=1500 +hold_every=2
	$(FCACHE_FTBL_RUN) +verilator+seed+47 +test=hold_table +ready=80

TESTS += fcache-hold_table

# Both loads again, failing when the lookup port holds a lookup back in more
# than 16 cycles of a phase
.PHONY: test-fcache-line_table_stall
test-fcache-line_table_stall: $(FCACHE_BUILD)/ftbl/Vtb_el_fcache_ftbl
	$(FCACHE_FTBL_RUN) +verilator+seed+36 +test=line_table +stall_check
	$(FCACHE_FTBL_RUN) +verilator+seed+1 +test=line_table +stall_check
	$(FCACHE_FTBL_RUN) +verilator+seed+7 +test=line_table +stall_check
	$(FCACHE_FTBL_RUN) +verilator+seed+1 +test=line_table +ready=80 +stall_check
	$(FCACHE_FTBL_RUN) +verilator+seed+2 +test=line_table +ready=80 +stall_check
	$(FCACHE_FTBL_RUN) +verilator+seed+3 +test=line_table +ready=80 +stall_check

TESTS += fcache-line_table_stall

# Known failure: every eviction waits for the decision of the off-chip timers
# before its write-back, which stalls the lookup port beyond 16 cycles a phase
XFAIL += fcache-line_table_stall

# New flows that no client writes, evicted and found again with a zero context
.PHONY: test-fcache-unwritten_new
test-fcache-unwritten_new: $(FCACHE_BUILD)/ftbl/Vtb_el_fcache_ftbl
	$(FCACHE_FTBL_RUN) +verilator+seed+41 +test=unwritten_new

TESTS += fcache-unwritten_new
