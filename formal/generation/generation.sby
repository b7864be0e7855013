[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -DSCO_NUM_LANES=8 -DSCO_NUM_CHANNELS=4 -DSCO_CODE_WIDTH=4 -I. sco_pkg.sv sco_taps_pkg.sv sco_ram_1p.sv sco_ingress.sv sco_lutpool_spare.sv sco_lutpool.sv sco_ogain.sv sco_skew_pkg.sv sco_skew_pass.sv sco_skew.sv sco_egress.sv sco_datapath.sv sco_coef_pkg.sv sco_period.sv sco_coef_limits.sv sco_coef_detect.sv sco_coef_metric.sv sco_coef.sv sco_generation_harness.sv --top sco_generation_harness
prep -top sco_generation_harness

[files]
../../rtl/sco_pkg.sv
../../rtl/sco_assert.svh
../../rtl/sco_taps_pkg.sv
../../rtl/lib/sco_ram_1p.sv
../../rtl/sco_ingress.sv
../../rtl/sco_lutpool_spare.sv
../../rtl/sco_lutpool.sv
../../rtl/sco_ogain.sv
../../rtl/sco_skew_pkg.sv
../../rtl/sco_skew_pass.sv
../../rtl/sco_skew.sv
../../rtl/sco_egress.sv
../../rtl/sco_datapath.sv
../../rtl/sco_coef_pkg.sv
../../rtl/sco_period.sv
../../rtl/sco_coef_limits.sv
../../rtl/sco_coef_detect.sv
../../rtl/sco_coef_metric.sv
../../rtl/sco_coef.sv
sco_generation_harness.sv
