rtl/dfa/el_dfa_merge.v
rtl/dfa/el_dfa_rmem.v
rtl/dfa/el_dfa_patch.v
rtl/dfa/el_dfa_ctx.v
rtl/dfa/el_dfa_sched.v
rtl/dfa/el_dfa_outq.v
rtl/dfa/el_dfa_engine.v
rtl/dfa/el_dfa.v
