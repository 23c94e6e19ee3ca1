formal/bhr_merge_check.sv
formal/tb_merge_check.sv
