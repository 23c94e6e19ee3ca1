dv/jeq/unit/frame/tb_jeq_frame.sv
