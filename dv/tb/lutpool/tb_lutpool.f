dv/tb/lutpool/tb_lutpool_pkg.sv
dv/tb/lutpool/tb_lutpool.sv
