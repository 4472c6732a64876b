# ============================================================================
# tcp.mk : TCP tracking unit tests
# ============================================================================

TCP_BUILD     := $(BUILD)/tcp
TCP_VERILATOR := $(VERILATOR) --binary --timing --assert -Wall -j 2 -Irtl/include \
                 --timescale 1ns/1ps --x-assign unique --x-initial unique
TCP_SOURCES   := $(shell cat rtl/tcp.f) rtl/lib/el_fifo.v rtl/lib/el_fifo_sram.v \
                 rtl/lib/el_ram_1r1w.v dv/checkers/el_hs_chk.sv \
                 dv/checkers/el_tcp_chk.sv dv/unit/tcp/tb_el_tcp.sv

$(TCP_BUILD)/Vtb_el_tcp: $(TCP_SOURCES) rtl/include/el_tcp_defs.vh rtl/include/el_ftbl_defs.vh \
                        rtl/include/el_rsm_defs.vh mk/tcp.mk
	mkdir -p $(TCP_BUILD)
	$(TCP_VERILATOR) --Mdir $(TCP_BUILD) --top-module tb_el_tcp $(TCP_SOURCES)

# tcp_test(name, seed)
define tcp_test
.PHONY: test-tcp-$(1)
test-tcp-$(1): $(TCP_BUILD)/Vtb_el_tcp
	$(TCP_BUILD)/Vtb_el_tcp +test=$(1) +verilator+rand+reset+2 +verilator+seed+$(2)

TESTS += tcp-$(1)
endef

$(eval $(call tcp_test,directed,3))
$(eval $(call tcp_test,cases,5))
$(eval $(call tcp_test,marks,47))
$(eval $(call tcp_test,epoch,53))
$(eval $(call tcp_test,burst,7))
$(eval $(call tcp_test,random,11))
$(eval $(call tcp_test,error,13))
$(eval $(call tcp_test,fin,17))
$(eval $(call tcp_test,refused,19))
$(eval $(call tcp_test,lost,23))
$(eval $(call tcp_test,lostctx,79))
$(eval $(call tcp_test,evfwd,31))
$(eval $(call tcp_test,ninth,37))
$(eval $(call tcp_test,findata,41))
$(eval $(call tcp_test,cmperr,43))
$(eval $(call tcp_test,reset,29))
$(eval $(call tcp_test,release,41))
$(eval $(call tcp_test,gen,59))
$(eval $(call tcp_test,sidelane,61))
$(eval $(call tcp_test,aging,61))
$(eval $(call tcp_test,rstdata,67))
$(eval $(call tcp_test,covered,71))
$(eval $(call tcp_test,retxwait,73))
$(eval $(call tcp_test,arrival,79))

.PHONY: test-tcp-random-b
test-tcp-random-b: $(TCP_BUILD)/Vtb_el_tcp
	$(TCP_BUILD)/Vtb_el_tcp +test=random +verilator+rand+reset+2 +verilator+seed+23

TESTS += tcp-random-b
