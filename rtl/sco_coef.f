+incdir+rtl
rtl/sco_coef_pkg.sv
rtl/sco_period.sv
rtl/sco_coef_limits.sv
rtl/sco_coef_detect.sv
rtl/sco_coef_metric.sv
rtl/sco_coef.sv
rtl/sco_coef_checks.sv
