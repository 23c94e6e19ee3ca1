formal/bhr_rls_issue_check.sv
formal/tb_rls_issue_check.sv
