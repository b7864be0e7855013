+incdir+rtl
rtl/sco_pkg.sv
rtl/sco_taps_pkg.sv
rtl/lib/sco_rst_sync.sv
rtl/lib/sco_ram_1p.sv
rtl/lib/sco_ram_1r1w.sv
rtl/sco_ingress.sv
rtl/sco_lutpool_spare.sv
rtl/sco_lutpool.sv
rtl/sco_ogain.sv
rtl/sco_skew_pkg.sv
rtl/sco_skew_pass.sv
rtl/sco_skew.sv
rtl/sco_egress.sv
rtl/sco_datapath.sv
rtl/sco_top.sv
