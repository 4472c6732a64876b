# ============================================================================
# lib.mk : shared block unit tests
# ============================================================================

LIB_BUILD     := $(BUILD)/lib
LIB_VERILATOR := $(VERILATOR) --binary --timing --assert -Wall -j 4 -Irtl/include \
                 --timescale 1ns/1ps --x-assign unique --x-initial unique --no-skip-identical
LIB_RUN_ARGS  := +verilator+rand+reset+2 +verilator+seed+7
LIB_CHECKERS  := dv/checkers/el_hs_chk.sv dv/checkers/el_fifo_chk.sv dv/checkers/el_axi_chk.sv \
                 dv/checkers/el_lib_bind.sv dv/checkers/el_fifo_order_chk.sv \
                 dv/checkers/el_rr_arb_chk.sv dv/checkers/el_axi_order_chk.sv \
                 dv/checkers/el_order_bind.sv
LIB_ASAP7     := +define+EL_ASAP7 -f rtl/lib/asap7/macros.f -f rtl/lib/asap7/models.f
LIB_RAM_TB    := tb_el_ram_sp_lane.sv tb_el_ram_1r1w_lane.sv tb_el_ram.sv
LIB_AXI_TB    := tb_el_axi_client.sv tb_el_axi_memory.sv tb_el_axi_arb.sv
LIB_SOURCES   := $(wildcard rtl/lib/*.v rtl/lib/asap7/*.v dv/checkers/*.sv dv/unit/lib/*.sv) \
                 rtl/include/el_defs.vh

# lib_test(name, top, testbench files, extra verilator arguments)
define lib_test
.PHONY: test-lib-$(1)
test-lib-$(1): $(LIB_BUILD)/$(1)/V$(2)
	$(LIB_BUILD)/$(1)/V$(2) $(LIB_RUN_ARGS)

$(LIB_BUILD)/$(1)/V$(2): $(LIB_SOURCES) rtl/lib.f mk/lib.mk
	mkdir -p $(LIB_BUILD)/$(1)
	$(LIB_VERILATOR) --Mdir $(LIB_BUILD)/$(1) --top-module $(2) $(4) -f rtl/lib.f \
	    $(LIB_CHECKERS) dv/unit/lib/el_lib_tb_pkg.sv $(addprefix dv/unit/lib/,$(3))

TESTS += lib-$(1)
endef

$(eval $(call lib_test,fifo,tb_el_fifo,tb_el_fifo_lane.sv tb_el_fifo.sv,))
$(eval $(call lib_test,fifo_sram,tb_el_fifo_sram,tb_el_fifo_lane.sv tb_el_fifo_sram.sv,))
$(eval $(call lib_test,fifo_sram_asap7,tb_el_fifo_sram,tb_el_fifo_lane.sv tb_el_fifo_sram.sv,$(LIB_ASAP7)))
$(eval $(call lib_test,rr_arb,tb_el_rr_arb,tb_el_rr_arb_lane.sv tb_el_rr_arb.sv,))
$(eval $(call lib_test,ram,tb_el_ram,$(LIB_RAM_TB),))
$(eval $(call lib_test,ram_asap7,tb_el_ram,$(LIB_RAM_TB),$(LIB_ASAP7)))
$(eval $(call lib_test,axi_arb,tb_el_axi_arb,$(LIB_AXI_TB),))
