# base case of 16 cycles from reset and k-induction at depth 16
[options]
mode prove
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -DSCO_NUM_LANES=8 -DSCO_NUM_CHANNELS=4 -DSCO_CODE_WIDTH=4 -I. sco_pkg.sv sco_ram_1r1w.sv sco_hist_ram.sv sco_hist.sv sco_hist_once_harness.sv --top sco_hist_once_harness
prep -top sco_hist_once_harness

[files]
../../rtl/sco_pkg.sv
../../rtl/sco_assert.svh
../../rtl/lib/sco_ram_1r1w.sv
../../rtl/sco_hist_ram.sv
../../rtl/sco_hist.sv
sco_hist_once_harness.sv
