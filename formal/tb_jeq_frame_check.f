rtl/bhr_jeq_pkg.sv
rtl/bhr_jeq_frame_pkg.sv
rtl/bhr_jeq_frame_fifo.sv
rtl/bhr_jeq_frame_sync.sv
rtl/bhr_jeq_frame_out.sv
rtl/bhr_jeq_frame_sse.sv
rtl/bhr_jeq_frame.sv
formal/bhr_jeq_frame_check.sv
formal/tb_jeq_frame_check.sv
