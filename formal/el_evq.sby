# ============================================================================
# el_evq.sby : el_evq ring records, indices and head
# ============================================================================

[tasks]
ring

[options]
mode prove
timeout 900
depth 8

[engines]
smtbmc boolector

[script]
read_slang -I . --top el_evq_formal el_rr_arb.v el_evq.v el_evq_ring_chk.sv el_evq_formal.sv
prep -top el_evq_formal

[files]
../rtl/lib/el_rr_arb.v
../rtl/evq/el_evq.v
../rtl/include/el_defs.vh
../dv/checkers/el_evq_ring_chk.sv
el_evq_formal.sv
