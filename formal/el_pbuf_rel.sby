# ============================================================================
# el_pbuf_rel.sby : el_pbuf release order against a flow model
# ============================================================================

[tasks]
order
reach
direct

[options]
mode bmc
timeout 900
order: depth 21
reach: depth 21
direct: depth 23
reach: expect fail

[engines]
abc bmc3

[script]
order: read_slang -I . -G CELLS=2 -G FLOWS=2 --top el_pbuf_rel_formal el_fifo.v el_ram_sp.v el_ram_1r1w.v el_pbuf_rel.v el_pbuf_rel_chk.sv el_pbuf_rel_formal.sv
direct: read_slang -I . -G CELLS=4 -G FLOWS=2 -G DIRECT=1 --top el_pbuf_rel_formal el_fifo.v el_ram_sp.v el_ram_1r1w.v el_pbuf_rel.v el_pbuf_rel_chk.sv el_pbuf_rel_formal.sv
reach: read_slang -I . -G CELLS=2 -G FLOWS=2 -G REACH=1 --top el_pbuf_rel_formal el_fifo.v el_ram_sp.v el_ram_1r1w.v el_pbuf_rel.v el_pbuf_rel_chk.sv el_pbuf_rel_formal.sv
prep -top el_pbuf_rel_formal
memory_map
opt_clean

[files]
../rtl/lib/el_fifo.v
../rtl/lib/el_ram_sp.v
../rtl/lib/el_ram_1r1w.v
../rtl/pbuf/el_pbuf_rel.v
../rtl/include/el_defs.vh
../rtl/include/el_pbuf_defs.vh
../dv/checkers/el_pbuf_rel_chk.sv
el_pbuf_rel_formal.sv
