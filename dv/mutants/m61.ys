# ============================================================================
# m61.ys : equivalence of m61 by induction over all states
# ============================================================================

# Original
read_slang -I gold/rtl/include --top el_rsm_free gold/rtl/rsm/el_rsm_free.v
prep -flatten -top el_rsm_free
memory_map
async2sync
rename el_rsm_free gold
design -stash gold

# Mutant
read_slang -I gate/rtl/include --top el_rsm_free gate/rtl/rsm/el_rsm_free.v
prep -flatten -top el_rsm_free
memory_map
async2sync
rename el_rsm_free gate
design -stash gate

# Every register and output matched by name, then proved
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
