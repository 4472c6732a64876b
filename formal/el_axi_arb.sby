# ============================================================================
# el_axi_arb.sby : el_axi_arb write order and response routing
# ============================================================================

[tasks]
clients3
clients4

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
clients3: read_slang -G CLIENTS=3 -G ORDER_DEPTH=3 --top el_axi_arb_formal el_fifo.v el_rr_arb.v el_axi_arb.v el_axi_order_chk.sv el_axi_arb_formal.sv
clients4: read_slang -G CLIENTS=4 -G ORDER_DEPTH=2 --top el_axi_arb_formal el_fifo.v el_rr_arb.v el_axi_arb.v el_axi_order_chk.sv el_axi_arb_formal.sv
prep -top el_axi_arb_formal

[files]
../rtl/include/el_defs.vh
../rtl/lib/el_fifo.v
../rtl/lib/el_rr_arb.v
../rtl/lib/el_axi_arb.v
../dv/checkers/el_axi_order_chk.sv
el_axi_arb_formal.sv
