dv/jeq/tb/bhr_jeq_tb_if.sv
dv/jeq/tb/bhr_jeq_model_pkg.sv
dv/jeq/tb/bhr_jeq_tb_pkg.sv
dv/jeq/tb/tb_jeq.sv
