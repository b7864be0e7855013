+incdir+rtl
rtl/sco_pkg.sv
rtl/sco_taps_pkg.sv
rtl/lib/sco_rst_sync.sv
-f rtl/asap7/asap7.f
-f rtl/asap7/models.f
rtl/sco_ingress.sv
rtl/sco_lutpool_spare.sv
rtl/sco_lutpool.sv
rtl/sco_ogain.sv
rtl/sco_skew_pkg.sv
rtl/sco_skew_pass.sv
rtl/sco_skew.sv
rtl/sco_egress.sv
rtl/sco_datapath.sv
+incdir+dv/tb
dv/tb/sco_tb_pkg.sv
dv/tb/sco_generation_check.sv
dv/tb/tb_datapath.sv
