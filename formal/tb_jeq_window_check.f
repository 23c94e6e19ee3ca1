rtl/bhr_jeq_pkg.sv
rtl/bhr_jeq_intake.sv
rtl/bhr_jeq_zps.sv
rtl/bhr_jeq_pd.sv
rtl/bhr_jeq_timing.sv
formal/bhr_jeq_timing_check.sv
formal/bhr_jeq_window_check.sv
formal/tb_jeq_window_check.sv
