+incdir+dv/tb
dv/tb/bhr_tb_if.sv
dv/tb/bhr_model_pkg.sv
dv/tb/bhr_tb_pkg.sv
dv/tb/bhr_cand_checker.sv
dv/tb/bhr_progress_check.sv
dv/tb/tb_top.sv
