dv/tb/bhr_model_pkg.sv
dv/unit/bmu/unit_tb_pkg.sv
dv/unit/bmu/bmu_if.sv
dv/unit/bmu/bmu_tb_pkg.sv
dv/unit/bmu/tb_bmu.sv
