dv/jeq/unit/csr/tb_jeq_csr.sv
