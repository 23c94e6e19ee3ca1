rtl/bhr_pkg.sv
rtl/bhr_conv_pkg.sv
rtl/bhr_csr_pkg.sv
rtl/lib/bhr_rst_sync.sv
rtl/lib/bhr_ram_1r1w.sv
rtl/bhr_ingress_intake.sv
rtl/bhr_ingress_sched.sv
rtl/bhr_ingress_reader.sv
rtl/bhr_ingress_stream.sv
rtl/bhr_ingress.sv
rtl/bhr_bmu_pattern.sv
rtl/bhr_bmu.sv
rtl/bhr_lane_acs.sv
rtl/bhr_lane_llr.sv
rtl/bhr_lane_ctrl.sv
rtl/bhr_lane.sv
rtl/bhr_merge_fifo.sv
rtl/bhr_merge.sv
rtl/bhr_rls_pp.sv
rtl/bhr_rls_csa.sv
rtl/bhr_prefix_add.sv
rtl/bhr_rls_add.sv
rtl/bhr_rls_delay.sv
rtl/bhr_rls_recip.sv
rtl/bhr_rls_gain.sv
rtl/bhr_rls_pupdate.sv
rtl/bhr_rls_math.sv
rtl/bhr_rls_cand.sv
rtl/bhr_rls_issue.sv
rtl/bhr_rls.sv
rtl/bhr_coef_conv.sv
rtl/bhr_coef_init.sv
rtl/bhr_coef_access.sv
rtl/bhr_coef_live.sv
rtl/bhr_coef_status.sv
rtl/bhr_coef.sv
rtl/bhr_csr_adder.sv
rtl/bhr_csr_counter.sv
rtl/bhr_csr_stats.sv
rtl/bhr_csr_divider.sv
rtl/bhr_csr_quality.sv
rtl/bhr_csr.sv
rtl/bhr_ddnp.sv
