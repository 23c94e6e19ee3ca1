formal/bhr_rls_cand_check.sv
formal/tb_rls_cand_check.sv
