`verilator_config
// package constants serve every build and every unit, so a build need not use them all
lint_off -rule UNUSEDPARAM -file "*rtl/sco_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/sco_taps_pkg.sv"
// assertions disable on the asynchronous reset, which counts as a synchronous use of that net
lint_off -rule SYNCASYNCNET
// unit package constants serve every build, so a build need not use them all
lint_off -rule UNUSEDPARAM -file "*rtl/sco_coef_pkg.sv"
// the solver reads the window size of the period and a few limits of the configuration
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_solver.sv" -match "*'period_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_solver.sv" -match "*'cfg_i'*"
// the micro-instruction and the stage record travel whole, and each stage reads its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_solver_exec.sv" -match "*'uop_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_solver_exec.sv" -match "*'wb_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_solver_exec.sv" -match "*'stage'*"
// the coefficient unit reads the solve slot count, its own limits of the configuration, the
// bypass bits and the verdict's validity
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_coef.sv" -match "*'period_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_coef.sv" -match "*'cfg_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_coef.sv" -match "*'ctrl_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_coef.sv" -match "*'verdict_i'*"
