formal/bhr_lane_acs_check.sv
formal/tb_lane_acs_check.sv
