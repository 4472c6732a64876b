# ============================================================================
# el_pbuf_rel.sby : el_pbuf release order against a flow model
# ============================================================================

[tasks]
order

[options]
mode bmc
timeout 900
depth 22

[engines]
abc bmc3

[script]
read_slang -I . -G CELLS=2 -G FLOWS=2 --top el_pbuf_rel_formal el_fifo.v el_ram_sp.v el_ram_1r1w.v el_pbuf_rel.v el_pbuf_rel_chk.sv el_pbuf_rel_formal.sv
prep -top el_pbuf_rel_formal

[files]
../rtl/lib/el_fifo.v
../rtl/lib/el_ram_sp.v
../rtl/lib/el_ram_1r1w.v
../rtl/pbuf/el_pbuf_rel.v
../rtl/include/el_defs.vh
../rtl/include/el_pbuf_defs.vh
../dv/checkers/el_pbuf_rel_chk.sv
el_pbuf_rel_formal.sv
