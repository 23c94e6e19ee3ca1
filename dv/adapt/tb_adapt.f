+incdir+dv/tb
dv/tb/bhr_tb_if.sv
dv/tb/bhr_model_pkg.sv
dv/tb/bhr_tb_pkg.sv
dv/acc/bhr_acc_pkg.sv
dv/adapt/bhr_adapt_if.sv
dv/adapt/bhr_adapt_pkg.sv
dv/adapt/tb_adapt.sv
