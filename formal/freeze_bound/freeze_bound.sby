[options]
# prove mode: base case of 6 cycles from reset, induction depth 6
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DSCO_NUM_LANES=8 -DSCO_NUM_CHANNELS=4 -DSCO_CODE_WIDTH=4 -I. sco_pkg.sv sco_health_fault.sv sco_freeze_bound_harness.sv --top sco_freeze_bound_harness
prep -top sco_freeze_bound_harness

[files]
../../rtl/sco_pkg.sv
../../rtl/sco_assert.svh
../../rtl/sco_health_fault.sv
sco_freeze_bound_harness.sv
