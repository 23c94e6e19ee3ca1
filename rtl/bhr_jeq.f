// Equalizer sources, packages first
rtl/bhr_jeq_pkg.sv
rtl/bhr_jeq_frame_pkg.sv
rtl/lib/bhr_rst_sync.sv
rtl/bhr_jeq_cfg.sv
rtl/bhr_jeq_csr_counter.sv
rtl/bhr_jeq_csr.sv
rtl/bhr_jeq_frame_fifo.sv
rtl/bhr_jeq_frame_sync.sv
rtl/bhr_jeq_frame_out.sv
rtl/bhr_jeq_frame_sse.sv
rtl/bhr_jeq_frame.sv
rtl/bhr_jeq.sv
