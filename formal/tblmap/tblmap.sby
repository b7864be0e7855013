# base case of 4 cycles from reset and k-induction at depth 4
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DSCO_NUM_LANES=8 -DSCO_NUM_CHANNELS=4 -DSCO_CODE_WIDTH=4 -I. sco_pkg.sv sco_ram_1p.sv sco_lutpool_spare.sv sco_lutpool.sv sco_tblmap_harness.sv --top sco_tblmap_harness
prep -top sco_tblmap_harness

[files]
../../rtl/sco_pkg.sv
../../rtl/sco_assert.svh
../../rtl/lib/sco_ram_1p.sv
../../rtl/sco_lutpool_spare.sv
../../rtl/sco_lutpool.sv
sco_tblmap_harness.sv
