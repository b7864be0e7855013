`verilator_config
// package constants serve every build and every unit, so a build need not use them all
lint_off -rule UNUSEDPARAM -file "*rtl/sco_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/sco_taps_pkg.sv"
// assertions disable on the asynchronous reset, which counts as a synchronous use of that net
lint_off -rule SYNCASYNCNET
