# ============================================================================
# el_pbuf_free.sby : el_pbuf free list against a cell model
# ============================================================================

[tasks]
cells4
cells8

[options]
mode prove
timeout 900
cells8: depth 6

[engines]
cells4: abc pdr
cells8: smtbmc boolector

[script]
cells4: read_slang -I . -G CELLS=4 --top el_pbuf_free_formal el_ram_sp.v el_pbuf_free.v el_pbuf_free_chk.sv el_pbuf_free_formal.sv
cells8: read_slang -I . -G CELLS=8 --top el_pbuf_free_formal el_ram_sp.v el_pbuf_free.v el_pbuf_free_chk.sv el_pbuf_free_formal.sv
prep -top el_pbuf_free_formal

[files]
../rtl/lib/el_ram_sp.v
../rtl/pbuf/el_pbuf_free.v
../rtl/include/el_defs.vh
../rtl/include/el_pbuf_defs.vh
../dv/checkers/el_pbuf_free_chk.sv
el_pbuf_free_formal.sv
