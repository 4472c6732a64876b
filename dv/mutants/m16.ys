# ============================================================================
# m16.ys : equivalence of m16 by induction over all states
# ============================================================================

# Original
read_slang -I gold/rtl/include --top el_tcp_class gold/rtl/tcp/el_tcp_class.v
prep -flatten -top el_tcp_class
memory_map
async2sync
rename el_tcp_class gold
design -stash gold

# Mutant
read_slang -I gate/rtl/include --top el_tcp_class gate/rtl/tcp/el_tcp_class.v
prep -flatten -top el_tcp_class
memory_map
async2sync
rename el_tcp_class gate
design -stash gate

# Every register and output matched by name, then proved
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
