# ============================================================================
# rsm.mk : reassembly store unit tests
# ============================================================================

RSM_BUILD     := $(BUILD)/rsm
RSM_VERILATOR := $(VERILATOR) --binary --timing --assert -Wall -Wno-IMPURE -j 2 --no-skip-identical \
                 --timescale 1ns/1ps --x-assign unique --x-initial unique -Irtl/include
RSM_CHECKERS  := dv/checkers/el_hs_chk.sv dv/checkers/el_fifo_chk.sv \
                 dv/checkers/el_lib_bind.sv dv/checkers/el_rsm_chk.sv \
                 dv/checkers/el_rsm_ctl_chk.sv
RSM_SOURCES   := $(wildcard rtl/lib/*.v rtl/rsm/*.v) rtl/include/el_rsm_defs.vh \
                 rtl/include/el_defs.vh rtl/include/el_tcp_defs.vh $(RSM_CHECKERS) dv/unit/rsm/tb_el_rsm.sv \
                 rtl/rsm.f rtl/lib.f mk/rsm.mk
RSM_RUN       := $(RSM_BUILD)/sim/Vtb_el_rsm +verilator+rand+reset+2

# Verilator inlines every task and function into its caller, which made the
# testbench's main process one C++ function of 53 MB. The testbench's
# functions are kept as functions (no_inline_task), and IMPURE is waived:
# they read and write model state of the testbench module, which only
# clocked processes read, so no scheduling depends on it.
$(RSM_BUILD)/sim/Vtb_el_rsm: $(RSM_SOURCES)
	mkdir -p $(RSM_BUILD)/sim
	$(RSM_VERILATOR) --Mdir $(RSM_BUILD)/sim --top-module tb_el_rsm -f rtl/lib.f -f rtl/rsm.f \
	    $(RSM_CHECKERS) dv/unit/rsm/tb_el_rsm.sv

# rsm_test(name, run arguments)
define rsm_test
.PHONY: test-rsm-$(1)
test-rsm-$(1): $(RSM_BUILD)/sim/Vtb_el_rsm
	$(RSM_RUN) $(2)

TESTS += rsm-$(1)
endef

$(eval $(call rsm_test,order,+verilator+seed+21 +mode=1))
$(eval $(call rsm_test,full,+verilator+seed+22 +mode=2))
$(eval $(call rsm_test,pool,+verilator+seed+23 +mode=3 +blocks=12 +unit=300))
$(eval $(call rsm_test,free,+verilator+seed+24 +mode=4))
$(eval $(call rsm_test,skip,+verilator+seed+25 +mode=5))
$(eval $(call rsm_test,slowb,+verilator+seed+26 +mode=6))
$(eval $(call rsm_test,random,+verilator+seed+27 +mode=0 +commands=1500 +blocks=61 +flows=8))
$(eval $(call rsm_test,small,+verilator+seed+28 +mode=0 +commands=1500 +blocks=200 +flows=24 +unit=64))
$(eval $(call rsm_test,fast,+verilator+seed+29 +mode=0 +commands=800 +valid=100 +ready=100))
$(eval $(call rsm_test,reset,+verilator+seed+30 +mode=0 +commands=1200 +resets=3))
$(eval $(call rsm_test,rate,+verilator+seed+31 +mode=0 +commands=600 +valid=100 +ready=100 +unit=1400 +flows=16 +blocks=400 +rmin=60 +rmax=60 +bmin=60 +bmax=60))
$(eval $(call rsm_test,compare,+verilator+seed+32 +mode=7))
$(eval $(call rsm_test,span,+verilator+seed+33 +mode=8))
$(eval $(call rsm_test,void,+verilator+seed+34 +mode=9))
$(eval $(call rsm_test,keep,+verilator+seed+35 +mode=10))
$(eval $(call rsm_test,keep-random,+verilator+seed+36 +mode=0 +commands=1500 +blocks=61 +flows=8 +keep=50))
$(eval $(call rsm_test,fin,+verilator+seed+37 +mode=11))
$(eval $(call rsm_test,findata,+verilator+seed+40 +mode=13))
$(eval $(call rsm_test,axierr,+verilator+seed+38 +mode=12))
$(eval $(call rsm_test,random-err,+verilator+seed+39 +mode=0 +commands=1500 +blocks=61 +flows=8 +rderr=5 +lerr=5 +sperr=10))
$(eval $(call rsm_test,split,+verilator+seed+43 +mode=14))
$(eval $(call rsm_test,initerr,+verilator+seed+41 +mode=0 +commands=800 +blocks=400 +flows=16 +initerr=2))
$(eval $(call rsm_test,listwr,+verilator+seed+44 +mode=15))
$(eval $(call rsm_test,stale,+verilator+seed+46 +mode=16 +blocks=128))
$(eval $(call rsm_test,random-listwr,+verilator+seed+45 +mode=0 +commands=1500 +blocks=61 +flows=8 +lwerr=5 +lerr=5))

# el_tcp and el_rsm together
RSM_PAIR_SOURCES := $(RSM_SOURCES) $(shell cat rtl/tcp.f) rtl/include/el_tcp_defs.vh \
                    dv/checkers/el_tcp_chk.sv dv/unit/rsm/tb_rsm_tcp.sv

$(RSM_BUILD)/pair/Vtb_rsm_tcp: $(RSM_PAIR_SOURCES)
	mkdir -p $(RSM_BUILD)/pair
	$(RSM_VERILATOR) --Mdir $(RSM_BUILD)/pair --top-module tb_rsm_tcp -f rtl/lib.f -f rtl/rsm.f \
	    -f rtl/tcp.f $(RSM_CHECKERS) dv/checkers/el_tcp_chk.sv dv/unit/rsm/tb_rsm_tcp.sv

# rsm_pair_test(name, seed)
define rsm_pair_test
.PHONY: test-rsm-$(1)
test-rsm-$(1): $(RSM_BUILD)/pair/Vtb_rsm_tcp
	$(RSM_BUILD)/pair/Vtb_rsm_tcp +verilator+rand+reset+2 +verilator+seed+$(2)

TESTS += rsm-$(1)
endef

RSM_PAIR_SEEDS := 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16

$(eval $(call rsm_pair_test,tcp,41))

.PHONY: test-rsm-tcp-lost
test-rsm-tcp-lost: $(RSM_BUILD)/pair/Vtb_rsm_tcp
	$(RSM_BUILD)/pair/Vtb_rsm_tcp +verilator+rand+reset+2 +verilator+seed+47 +lost

TESTS += rsm-tcp-lost

# FINs without payload sent ahead of N in each flow
# rsm_fin_test(name, seed)
define rsm_fin_test
.PHONY: test-rsm-$(1)
test-rsm-$(1): $(RSM_BUILD)/pair/Vtb_rsm_tcp
	$(RSM_BUILD)/pair/Vtb_rsm_tcp +verilator+rand+reset+2 +verilator+seed+$(2) +early_fin

TESTS += rsm-$(1)
endef

RSM_FIN_SEEDS := 1 2 3 4 5 6 7 8 9 10

$(eval $(call rsm_fin_test,tcp-fin,42))
$(foreach seed,$(RSM_FIN_SEEDS),$(eval $(call rsm_fin_test,tcp-fin-$(seed),$(seed))))
$(foreach seed,$(RSM_PAIR_SEEDS),$(eval $(call rsm_pair_test,tcp-$(seed),$(seed))))
