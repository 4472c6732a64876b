# ============================================================================
# csr.mk : register block unit test
# ============================================================================

CSR_BUILD := $(BUILD)/csr
CSR_RTL   := rtl/lib/el_fifo.v rtl/lib/el_fifo_sram.v rtl/lib/el_ram_1r1w.v rtl/csr/el_csr_cnt.v rtl/csr/el_csr_dma.v rtl/csr/el_csr.v

.PHONY: test-csr-regs
test-csr-regs: $(CSR_BUILD)/Vtb_el_csr $(CSR_BUILD)/rules/image.hex
	$(CSR_BUILD)/Vtb_el_csr +verilator+rand+reset+2 +verilator+seed+9 \
	  +image=$(CSR_BUILD)/rules/image.hex

$(CSR_BUILD)/rules/image.hex: dv/tests/cases/rules/basic.rules $(wildcard dv/rulec/*.py)
	mkdir -p $(CSR_BUILD)/rules
	$(PYTHON) dv/rulec/rulec.py --out $(CSR_BUILD)/rules --dfas 2 --base 128 $<

$(CSR_BUILD)/Vtb_el_csr: $(CSR_RTL) dv/unit/csr/tb_el_csr.sv mk/csr.mk
	mkdir -p $(CSR_BUILD)
	$(VERILATOR) --binary --timing --assert -Wall -j 4 -Irtl/include --Mdir $(CSR_BUILD) \
	  --no-skip-identical --timescale 1ns/1ps --top-module tb_el_csr $(CSR_RTL) dv/unit/csr/tb_el_csr.sv

TESTS += csr-regs

# injected error responses: error registers, records, rule loads with read errors
.PHONY: test-csr-axi-err
test-csr-axi-err: $(CSR_BUILD)/Vtb_el_csr $(CSR_BUILD)/rules/image.hex
	$(CSR_BUILD)/Vtb_el_csr +verilator+rand+reset+2 +verilator+seed+10 +axi_errors \
	  +image=$(CSR_BUILD)/rules/image.hex

TESTS += csr-axi-err

# a normal load into a slot waits while el_tcp reports a range of it queued
.PHONY: test-csr-queued
test-csr-queued: $(CSR_BUILD)/Vtb_el_csr $(CSR_BUILD)/rules/image.hex
	$(CSR_BUILD)/Vtb_el_csr +verilator+rand+reset+2 +verilator+seed+11 +queued \
	  +image=$(CSR_BUILD)/rules/image.hex

TESTS += csr-queued

# generation headers whose action or rule count breaks the image format
.PHONY: test-csr-header
test-csr-header: $(CSR_BUILD)/Vtb_el_csr $(CSR_BUILD)/rules/image.hex
	$(CSR_BUILD)/Vtb_el_csr +verilator+rand+reset+2 +verilator+seed+12 +header_checks \
	  +image=$(CSR_BUILD)/rules/image.hex

TESTS += csr-header
