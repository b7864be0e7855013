# reference unit, the copy with fill sums two bits wider that make skew-equivalence writes
read_slang -DSYNTHESIS -Ibuild/skew_equivalence/gold build/skew_equivalence/gold/sco_pkg.sv build/skew_equivalence/gold/sco_taps_pkg.sv build/skew_equivalence/gold/sco_skew_pkg.sv build/skew_equivalence/gold/sco_skew_pass.sv build/skew_equivalence/gold/sco_skew.sv --top sco_skew
prep -flatten -top sco_skew
memory_map
opt -fast
async2sync
rename sco_skew gold
design -stash gold

# unit of this tree
read_slang -DSYNTHESIS -Irtl rtl/sco_pkg.sv rtl/sco_taps_pkg.sv rtl/sco_skew_pkg.sv rtl/sco_skew_pass.sv rtl/sco_skew.sv --top sco_skew
prep -flatten -top sco_skew
memory_map
opt -fast
async2sync
rename sco_skew gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
# the fill registers differ in width, stay unpaired and are proved through
equiv_make gold gate equiv
hierarchy -top equiv
opt_clean
opt_merge -share_all
opt_clean
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
