dv/jeq/unit/vit/jeq_vit_model_pkg.sv
dv/jeq/unit/vit/jeq_vit_tb_pkg.sv
dv/jeq/unit/vit/jeq_vit_if.sv
dv/jeq/unit/vit/tb_jeq_vit.sv
