+incdir+rtl
+incdir+dv/tb/regs
rtl/sco_pkg.sv
-f rtl/sco_regs.f
dv/tb/sco_tb_pkg.sv
dv/tb/regs/tb_regs.sv
dv/tb/props/sco_regs_props.sv
