[gold]
read_slang -DSYNTHESIS -Ibuild/skew_equivalence/gold build/skew_equivalence/gold/sco_pkg.sv build/skew_equivalence/gold/sco_taps_pkg.sv build/skew_equivalence/gold/sco_skew_pkg.sv build/skew_equivalence/gold/sco_skew_pass.sv build/skew_equivalence/gold/sco_skew.sv --top sco_skew
prep -top sco_skew

[gate]
read_slang -DSYNTHESIS -Irtl rtl/sco_pkg.sv rtl/sco_taps_pkg.sv rtl/sco_skew_pkg.sv rtl/sco_skew_pass.sv rtl/sco_skew.sv --top sco_skew
prep -top sco_skew

[strategy sat]
use sat
depth 4
