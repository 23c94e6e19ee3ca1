[tasks]
stall_bmc stall bmc
ready_bmc ready bmc
stall_cover stall cover

[options]
bmc: mode bmc
stall_bmc: depth 17
ready_bmc: depth 17
cover: mode cover
cover: depth 16
timeout 290

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
stall: ! sed -e 's/SLOTS = 16;/SLOTS = 4;/' -e 's/SLOT_W = 4;/SLOT_W = 2;/' -e 's/OUT_FIFO_DEPTH = 66;/OUT_FIFO_DEPTH = 1;/' -e 's/ACQ_MIN = 28;/ACQ_MIN = 2;/' bhr_jeq_pkg.sv > bhr_jeq_pkg_small.sv
ready: ! sed -e 's/SLOTS = 16;/SLOTS = 4;/' -e 's/SLOT_W = 4;/SLOT_W = 2;/' -e 's/OUT_FIFO_DEPTH = 66;/OUT_FIFO_DEPTH = 4;/' -e 's/ACQ_MIN = 28;/ACQ_MIN = 2;/' bhr_jeq_pkg.sv > bhr_jeq_pkg_small.sv
stall: read_slang -D SYNTHESIS -D FORMAL -I . bhr_jeq_pkg_small.sv bhr_jeq_frame_pkg.sv bhr_jeq_frame_fifo.sv bhr_jeq_frame_sync.sv bhr_jeq_frame_out.sv bhr_jeq_frame_sse.sv bhr_jeq_frame.sv bhr_jeq_frame_check.sv --top bhr_jeq_frame_check -G MaxData=16 -G PassValues=0 -G FixedSearch=1 -G HeldReady=0
ready: read_slang -D SYNTHESIS -D FORMAL -I . bhr_jeq_pkg_small.sv bhr_jeq_frame_pkg.sv bhr_jeq_frame_fifo.sv bhr_jeq_frame_sync.sv bhr_jeq_frame_out.sv bhr_jeq_frame_sse.sv bhr_jeq_frame.sv bhr_jeq_frame_check.sv --top bhr_jeq_frame_check -G MaxData=16 -G PassValues=0 -G FixedSearch=1 -G HeldReady=1
prep -top bhr_jeq_frame_check

[files]
../rtl/bhr_jeq_pkg.sv
../rtl/lib/bhr_assert.svh
../rtl/bhr_jeq_frame_pkg.sv
../rtl/bhr_jeq_frame_fifo.sv
../rtl/bhr_jeq_frame_sync.sv
../rtl/bhr_jeq_frame_out.sv
../rtl/bhr_jeq_frame_sse.sv
../rtl/bhr_jeq_frame.sv
bhr_jeq_frame_check.sv
