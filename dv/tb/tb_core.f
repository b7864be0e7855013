-f rtl/sco_top.f
dv/tb/sco_tb_pkg.sv
dv/tb/sco_generation_check.sv
dv/tb/sco_freeze_check.sv
dv/tb/sco_core_tb_pkg.sv
dv/tb/tb_core.sv
