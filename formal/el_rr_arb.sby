# ============================================================================
# el_rr_arb.sby : el_rr_arb grants and wait bound
# ============================================================================

[tasks]
n1
n3
n4
n5

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
n1: read_slang -G N=1 --top el_rr_arb_formal el_rr_arb.v el_rr_arb_chk.sv el_rr_arb_formal.sv
n3: read_slang -G N=3 --top el_rr_arb_formal el_rr_arb.v el_rr_arb_chk.sv el_rr_arb_formal.sv
n4: read_slang -G N=4 --top el_rr_arb_formal el_rr_arb.v el_rr_arb_chk.sv el_rr_arb_formal.sv
n5: read_slang -G N=5 --top el_rr_arb_formal el_rr_arb.v el_rr_arb_chk.sv el_rr_arb_formal.sv
prep -top el_rr_arb_formal

[files]
../rtl/lib/el_rr_arb.v
../dv/checkers/el_rr_arb_chk.sv
el_rr_arb_formal.sv
