dv/tb/solver/tb_solver.sv
