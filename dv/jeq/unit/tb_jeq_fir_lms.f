dv/jeq/unit/fir_lms/jeq_fir_lms_model_pkg.sv
dv/jeq/unit/fir_lms/jeq_fir_lms_tb_pkg.sv
dv/jeq/unit/fir_lms/jeq_fir_lms_if.sv
dv/jeq/unit/fir_lms/tb_jeq_fir_lms.sv
