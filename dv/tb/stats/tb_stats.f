+incdir+rtl
rtl/sco_pkg.sv
-f rtl/sco_stats.f
dv/tb/props/sco_stats_port_props.sv
dv/tb/stats/tb_stats.sv
