rtl/sco_coef_checks.sv
dv/tb/coef/tb_coef.sv
