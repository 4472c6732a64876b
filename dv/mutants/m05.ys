# ============================================================================
# m05.ys : sequential equivalence of m05 from reset
# ============================================================================

# Original, storage without reset starts at zero
read_slang -I gold/rtl/include --top el_rsm_free gold/rtl/rsm/el_rsm_free.v
prep -flatten -top el_rsm_free
memory_map
techmap
opt -fast
zinit -all
setundef -zero
rename el_rsm_free gold
design -stash gold

# Mutant, the same except init_beat, which starts at any value
read_slang -I gate/rtl/include --top el_rsm_free gate/rtl/rsm/el_rsm_free.v
prep -flatten -top el_rsm_free
memory_map
techmap
opt -fast
zinit -all
setundef -zero
setattr -unset init w:init_beat
rename el_rsm_free gate
design -stash gate

# Miter with every input shared and every output compared
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
read_verilog -formal -sv gold/dv/mutants/eq_reset.sv
hierarchy -top eq_reset
proc
flatten
setundef -undriven -anyseq

# Formal model as AIGER
async2sync
chformal -assume -early
formalff -setundef -clk2ff -ff2anyinit
opt -fast
techmap
simplemap
dffunmap
aigmap
opt_clean
write_aiger -I -B -zinit -no-startoffset miter.aig
