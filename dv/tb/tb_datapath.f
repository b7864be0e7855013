-f rtl/sco_top.f
+incdir+dv/tb
dv/tb/sco_tb_pkg.sv
dv/tb/sco_generation_check.sv
dv/tb/tb_datapath.sv
