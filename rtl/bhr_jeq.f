// Equalizer sources, packages first
rtl/bhr_jeq_pkg.sv
rtl/bhr_jeq_interp_pkg.sv
rtl/bhr_jeq_frame_pkg.sv
rtl/lib/bhr_rst_sync.sv
rtl/lib/bhr_ram_1r1w.sv
rtl/bhr_jeq_intake.sv
rtl/bhr_jeq_zps.sv
rtl/bhr_jeq_pd.sv
rtl/bhr_jeq_timing.sv
rtl/bhr_jeq_interp.sv
rtl/bhr_jeq_fir.sv
rtl/bhr_jeq_lms_grad.sv
rtl/bhr_jeq_lms.sv
rtl/bhr_jeq_vit_branch.sv
rtl/bhr_jeq_vit_acs.sv
rtl/bhr_jeq_vit_surv.sv
rtl/bhr_jeq_vit.sv
rtl/bhr_jeq_frame_fifo.sv
rtl/bhr_jeq_frame_sync.sv
rtl/bhr_jeq_frame_out.sv
rtl/bhr_jeq_frame_sse.sv
rtl/bhr_jeq_frame.sv
rtl/bhr_jeq_cfg.sv
rtl/bhr_jeq_csr_counter.sv
rtl/bhr_jeq_csr.sv
rtl/bhr_jeq.sv
