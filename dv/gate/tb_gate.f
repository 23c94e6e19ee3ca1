+define+GATE_LEVEL
+incdir+dv/tb
rtl/bhr_pkg.sv
rtl/bhr_conv_pkg.sv
rtl/bhr_csr_pkg.sv
dv/tb/bhr_tb_if.sv
dv/tb/bhr_model_pkg.sv
dv/tb/bhr_tb_pkg.sv
dv/tb/tb_top.sv
