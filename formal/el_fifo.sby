# ============================================================================
# el_fifo.sby : el_fifo and el_fifo_sram against a reference queue
# ============================================================================

[tasks]
flop2
flop3
flop4
flop5
sram8

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
flop2: read_slang -G DEPTH=2 --top el_fifo_formal el_fifo.v el_fifo_sram.v el_ram_1r1w.v el_fifo_order_chk.sv el_fifo_formal.sv
flop3: read_slang -G DEPTH=3 --top el_fifo_formal el_fifo.v el_fifo_sram.v el_ram_1r1w.v el_fifo_order_chk.sv el_fifo_formal.sv
flop4: read_slang -G DEPTH=4 --top el_fifo_formal el_fifo.v el_fifo_sram.v el_ram_1r1w.v el_fifo_order_chk.sv el_fifo_formal.sv
flop5: read_slang -G DEPTH=5 --top el_fifo_formal el_fifo.v el_fifo_sram.v el_ram_1r1w.v el_fifo_order_chk.sv el_fifo_formal.sv
sram8: read_slang -G DEPTH=8 -G SRAM=1 -G WIDTH=1 --top el_fifo_formal el_fifo.v el_fifo_sram.v el_ram_1r1w.v el_fifo_order_chk.sv el_fifo_formal.sv
prep -top el_fifo_formal

[files]
../rtl/include/el_defs.vh
../rtl/lib/el_fifo.v
../rtl/lib/el_fifo_sram.v
../rtl/lib/el_ram_1r1w.v
../dv/checkers/el_fifo_order_chk.sv
el_fifo_formal.sv
