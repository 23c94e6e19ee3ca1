dv/jeq/acc/bhr_jeq_acc_pkg.sv
dv/jeq/acc/tb_jeq_acc.sv
