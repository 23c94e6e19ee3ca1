rtl/bhr_pkg.sv
rtl/bhr_conv_pkg.sv
rtl/bhr_csr_pkg.sv
dv/tb/bhr_model_pkg.sv
dv/gate/tb_gate_reset.sv
