dv/tb/bhr_model_pkg.sv
dv/unit/bmu/unit_tb_pkg.sv
dv/unit/rls_math/rls_math_if.sv
dv/unit/rls_math/rls_math_tb_pkg.sv
dv/unit/rls_math/tb_rls_math.sv
