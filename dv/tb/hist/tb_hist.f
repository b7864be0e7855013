+incdir+rtl
rtl/sco_pkg.sv
rtl/lib/sco_ram_1p.sv
rtl/lib/sco_ram_1r1w.sv
-f rtl/sco_hist.f
dv/tb/hist/tb_hist.sv
