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
// the table loop reads the decision points, its own fields of the configuration, the decision
// events, the spare state and the end of a run
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_tloop.sv" -match "*'period_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_tloop.sv" -match "*'cfg_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_tloop.sv" -match "*'event_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_tloop.sv" -match "*'spare_status_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_tloop.sv" -match "*'run_i'*"
// the distinct total comes from lane RAM 0 alone, so the first-count flags of the others are left
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_hist.sv" -match "*'ram_first'*"
// the register file shows a few fields of each core record
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_regs_file.sv" -match "*'status_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_regs_file.sv" -match "*'generation_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_regs_file.sv" -match "*'spare_status_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_regs_file.sv" -match "*'hist_run_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_regs_events.sv" -match "*'verdict_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_regs_events.sv" -match "*'event_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_regs_events.sv" -match "*'hist_run_i'*"
// the table program takes its channel from the table loop's own records
lint_off -rule UNUSEDSIGNAL -file "*rtl/sco_solver.sv" -match "*'table_job_i'*"
