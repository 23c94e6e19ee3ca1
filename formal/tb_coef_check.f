formal/bhr_coef_check.sv
formal/tb_coef_check.sv
