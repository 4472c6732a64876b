# ============================================================================
# formal.mk : SymbiYosys proofs of shared blocks, event ring, el_pbuf, el_fcache
# ============================================================================

FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS  ?= 4

# file:task pairs, each one sby run, the longest first
FORMAL_RUNS := el_fcache_own:bmc el_pbuf_rel:prove4 el_fcache_own:reach el_pbuf_rel:cover \
               el_pbuf_rel:progress \
               el_pbuf_rel:prove el_pbuf_free:cells4 \
               el_pbuf_free:cells8 \
               el_fifo:flop2 el_fifo:flop3 el_fifo:flop4 el_fifo:flop5 el_fifo:sram8 \
               el_rr_arb:n1 el_rr_arb:n3 el_rr_arb:n4 el_rr_arb:n5 \
               el_axi_arb:clients3 el_axi_arb:clients4 \
               el_evq:ring

FORMAL_SOURCES := $(wildcard formal/*.sv formal/*.sby) rtl/lib/el_fifo.v rtl/lib/el_fifo_sram.v \
                  rtl/lib/el_ram_1r1w.v rtl/lib/el_rr_arb.v rtl/lib/el_axi_arb.v rtl/evq/el_evq.v \
                  rtl/include/el_defs.vh dv/checkers/el_fifo_order_chk.sv \
                  dv/checkers/el_rr_arb_chk.sv dv/checkers/el_axi_order_chk.sv \
                  dv/checkers/el_evq_ring_chk.sv rtl/lib/el_ram_sp.v rtl/pbuf/el_pbuf_free.v \
                  rtl/pbuf/el_pbuf_rel.v rtl/include/el_pbuf_defs.vh \
                  dv/checkers/el_pbuf_free_chk.sv dv/checkers/el_pbuf_rel_chk.sv \
                  $(wildcard rtl/fcache/*.v) rtl/include/el_fcache_defs.vh \
                  rtl/include/el_ftbl_defs.vh rtl/include/el_rsm_defs.vh

# The pbuf unit test includes the el_pbuf checkers of these proofs
PBUF_FORMAL_CHECKERS := dv/checkers/el_pbuf_free_chk.sv dv/checkers/el_pbuf_rel_chk.sv \
                        dv/checkers/el_pbuf_bind.sv

$(BUILD)/pbuf/sim/Vtb_el_pbuf $(BUILD)/pbuf/asap7/Vtb_el_pbuf: $(PBUF_FORMAL_CHECKERS)

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_BUILD)
	@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) $(addprefix $(FORMAL_BUILD)/,$(addsuffix .pass,$(subst :,_,$(FORMAL_RUNS)))); \
	  status=$$?; \
	  for run in $(subst :,_,$(FORMAL_RUNS)); do \
	    if [ -f $(FORMAL_BUILD)/$$run.pass ]; then echo "PASS $$run"; else echo "FAIL $$run"; fi; \
	  done; \
	  exit $$status

# An undecided proof (UNKNOWN, TIMEOUT or ERROR) fails like a counterexample.
define formal_run
$(FORMAL_BUILD)/$(1)_$(2).pass: $(FORMAL_SOURCES)
	@rm -f $$@
	@mkdir -p $(FORMAL_BUILD)
	cd formal && sby -f -d $(abspath $(FORMAL_BUILD))/$(1)_$(2) $(1).sby $(2) > $(abspath $(FORMAL_BUILD))/$(1)_$(2).log 2>&1 || \
	  { tail -n 5 $(abspath $(FORMAL_BUILD))/$(1)_$(2).log; exit 1; }
	@touch $$@
endef

$(foreach run,$(FORMAL_RUNS),$(eval $(call formal_run,$(word 1,$(subst :, ,$(run))),$(word 2,$(subst :, ,$(run))))))
