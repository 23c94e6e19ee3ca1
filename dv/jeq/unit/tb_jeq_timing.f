dv/jeq/unit/timing/timing_if.sv
dv/jeq/unit/timing/timing_tb_pkg.sv
dv/jeq/unit/timing/tb_jeq_timing.sv
