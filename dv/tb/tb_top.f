-f rtl/sco_top.f
+incdir+dv/tb
dv/tb/sco_tb_pkg.sv
dv/tb/sco_generation_check.sv
dv/tb/props/sco_coef_props.sv
dv/tb/props/sco_datapath_props.sv
dv/tb/props/sco_hist_ram_props.sv
dv/tb/props/sco_regs_props.sv
dv/tb/props/sco_stats_port_props.sv
dv/tb/props/sco_top_props.sv
dv/tb/props/sco_plan_covers.sv
dv/tb/tb_top.sv
