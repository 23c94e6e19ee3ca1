dv/tb/bhr_model_pkg.sv
dv/unit/bmu/unit_tb_pkg.sv
dv/unit/rls/rls_if.sv
dv/unit/rls/rls_tb_pkg.sv
dv/unit/rls/tb_rls.sv
