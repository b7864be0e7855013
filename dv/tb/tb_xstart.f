-f rtl/sco_top.f
+incdir+dv/tb
dv/tb/sco_tb_pkg.sv
dv/tb/tb_xstart.sv
