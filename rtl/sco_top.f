+incdir+rtl
rtl/sco_pkg.sv
rtl/sco_taps_pkg.sv
rtl/lib/sco_rst_sync.sv
rtl/lib/sco_ram_1p.sv
rtl/lib/sco_ram_1r1w.sv
rtl/sco_ingress.sv
rtl/sco_lutpool_spare.sv
rtl/sco_lutpool.sv
rtl/sco_ogain.sv
rtl/sco_skew_pkg.sv
rtl/sco_skew_pass.sv
rtl/sco_skew.sv
rtl/sco_egress.sv
rtl/sco_datapath.sv
rtl/sco_stats_pkg.sv
rtl/sco_stats_lanes.sv
rtl/sco_stats_slot.sv
rtl/sco_stats_variation.sv
rtl/sco_stats_flags.sv
rtl/sco_stats_port.sv
rtl/sco_stats.sv
rtl/sco_solver_pkg.sv
rtl/sco_solver_ucode_pkg.sv
rtl/sco_solver_mul.sv
rtl/sco_solver_div.sv
rtl/sco_solver_sqrt.sv
rtl/sco_solver_seq.sv
rtl/sco_solver_exec.sv
rtl/sco_solver.sv
rtl/sco_coef_pkg.sv
rtl/sco_period.sv
rtl/sco_coef_limits.sv
rtl/sco_coef_detect.sv
rtl/sco_coef_metric.sv
rtl/sco_coef.sv
rtl/sco_coef_checks.sv
rtl/sco_health_fault.sv
rtl/sco_health_sum.sv
rtl/sco_health_band.sv
rtl/sco_health_dead.sv
rtl/sco_health_verdict.sv
rtl/sco_health_log.sv
rtl/sco_health_fifo.sv
rtl/sco_health.sv
rtl/sco_hist_ram.sv
rtl/sco_hist.sv
rtl/sco_tloop.sv
rtl/sco_core.sv
rtl/sco_regs_pkg.sv
rtl/sco_regs_apb.sv
rtl/sco_regs_config.sv
rtl/sco_regs_requests.sv
rtl/sco_regs_file.sv
rtl/sco_regs_events.sv
rtl/sco_regs_ports.sv
rtl/sco_regs.sv
rtl/sco_top.sv
