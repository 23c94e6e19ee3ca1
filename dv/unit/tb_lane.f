dv/tb/bhr_model_pkg.sv
dv/unit/bmu/unit_tb_pkg.sv
dv/unit/lane/lane_plan_pkg.sv
dv/unit/lane/lane_if.sv
dv/unit/lane/lane_tb_pkg.sv
dv/unit/lane/tb_lane.sv
