+incdir+rtl
rtl/lib/sco_ram_1r1w.sv
rtl/sco_solver_pkg.sv
rtl/sco_solver_ucode_pkg.sv
rtl/sco_solver_mul.sv
rtl/sco_solver_div.sv
rtl/sco_solver_sqrt.sv
rtl/sco_solver_seq.sv
rtl/sco_solver_exec.sv
rtl/sco_solver.sv
