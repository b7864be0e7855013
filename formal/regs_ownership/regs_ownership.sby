# base case of 8 cycles from reset and k-induction at depth 8
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DSCO_NUM_LANES=8 -DSCO_NUM_CHANNELS=4 -DSCO_CODE_WIDTH=4 -I. sco_pkg.sv sco_regs_pkg.sv sco_regs_apb.sv sco_regs_config.sv sco_regs_requests.sv sco_regs_file.sv sco_regs_events.sv sco_regs_ports.sv sco_regs.sv sco_regs_props.sv sco_regs_ownership_harness.sv --top sco_regs_ownership_harness
prep -top sco_regs_ownership_harness

[files]
../../rtl/sco_pkg.sv
../../rtl/sco_assert.svh
../../rtl/sco_regs_pkg.sv
../../rtl/sco_regs_apb.sv
../../rtl/sco_regs_config.sv
../../rtl/sco_regs_requests.sv
../../rtl/sco_regs_file.sv
../../rtl/sco_regs_events.sv
../../rtl/sco_regs_ports.sv
../../rtl/sco_regs.sv
../../dv/tb/props/sco_regs_props.sv
sco_regs_ownership_harness.sv
