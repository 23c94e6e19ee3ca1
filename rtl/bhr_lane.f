rtl/bhr_pkg.sv
rtl/lib/bhr_ram_1r1w.sv
rtl/bhr_bmu_pattern.sv
rtl/bhr_bmu.sv
rtl/bhr_lane_acs.sv
rtl/bhr_lane_llr.sv
rtl/bhr_lane_ctrl.sv
rtl/bhr_lane.sv
