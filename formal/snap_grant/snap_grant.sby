# base case of 6 cycles from reset and k-induction at depth 6
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DSCO_NUM_LANES=8 -DSCO_NUM_CHANNELS=4 -DSCO_CODE_WIDTH=4 -I. sco_pkg.sv sco_stats_pkg.sv sco_stats_port.sv sco_stats_port_props.sv sco_snap_grant_harness.sv --top sco_snap_grant_harness
prep -top sco_snap_grant_harness

[files]
../../rtl/sco_pkg.sv
../../rtl/sco_assert.svh
../../rtl/sco_stats_pkg.sv
../../rtl/sco_stats_port.sv
../../dv/tb/props/sco_stats_port_props.sv
sco_snap_grant_harness.sv
