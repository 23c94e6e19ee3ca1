dv/unit/csr/csr_tb_pkg.sv
dv/unit/csr/tb_csr.sv
dv/unit/csr/regs_header.c
