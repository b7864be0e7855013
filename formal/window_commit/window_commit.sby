[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DSCO_NUM_LANES=8 -DSCO_NUM_CHANNELS=4 -DSCO_CODE_WIDTH=4 -I. sco_pkg.sv sco_coef_pkg.sv sco_period.sv sco_coef_limits.sv sco_coef_detect.sv sco_coef_metric.sv sco_coef.sv sco_window_commit_harness.sv --top sco_window_commit_harness
prep -top sco_window_commit_harness

[files]
../../rtl/sco_pkg.sv
../../rtl/sco_assert.svh
../../rtl/sco_coef_pkg.sv
../../rtl/sco_period.sv
../../rtl/sco_coef_limits.sv
../../rtl/sco_coef_detect.sv
../../rtl/sco_coef_metric.sv
../../rtl/sco_coef.sv
sco_window_commit_harness.sv
