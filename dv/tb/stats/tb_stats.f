+incdir+rtl
rtl/sco_pkg.sv
-f rtl/sco_stats.f
dv/tb/stats/tb_stats.sv
