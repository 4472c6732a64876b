# ============================================================================
# el_pbuf_rel.sby : el_pbuf release order and block rules against a flow model
# ============================================================================

[tasks]
prove
prove4
cover
progress

[options]
prove: mode prove
prove: depth 2
prove4: mode prove
prove4: depth 2
cover: mode cover
cover: depth 30
progress: mode bmc
progress: depth 20
timeout 900

[engines]
prove: smtbmc bitwuzla
prove4: smtbmc bitwuzla
cover: smtbmc yices
progress: smtbmc bitwuzla

[script]
prove: read_slang -I . -G CELLS=2 -G FLOWS=2 -G INVARIANTS=1 -G BOUND=0 --top el_pbuf_rel_formal el_fifo.v el_ram_sp.v el_ram_1r1w.v el_pbuf_rel.v el_pbuf_rel_chk.sv el_pbuf_rel_formal.sv
prove4: read_slang -I . -G CELLS=4 -G FLOWS=2 -G INVARIANTS=1 -G BOUND=0 --top el_pbuf_rel_formal el_fifo.v el_ram_sp.v el_ram_1r1w.v el_pbuf_rel.v el_pbuf_rel_chk.sv el_pbuf_rel_formal.sv
progress: read_slang -I . -G CELLS=2 -G FLOWS=2 --top el_pbuf_rel_formal el_fifo.v el_ram_sp.v el_ram_1r1w.v el_pbuf_rel.v el_pbuf_rel_chk.sv el_pbuf_rel_formal.sv
cover: read_slang -I . -G CELLS=2 -G FLOWS=2 -G DIRECT=1 -G COVERS=1 -G BOUND=0 --top el_pbuf_rel_formal el_fifo.v el_ram_sp.v el_ram_1r1w.v el_pbuf_rel.v el_pbuf_rel_chk.sv el_pbuf_rel_formal.sv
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
