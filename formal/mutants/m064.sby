[tasks]
frame

[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
# The mutant's packages must be the unchanged ones, which both units share
! cmp mutant/bhr_jeq_pkg.sv bhr_jeq_pkg.sv
! cmp mutant/bhr_jeq_frame_pkg.sv bhr_jeq_frame_pkg.sv
! cmp mutant/bhr_assert.svh bhr_assert.svh
! mkdir -p renamed
! for name in fifo sync out sse; do sed -e 's/\<\(bhr_jeq_frame\(_fifo\|_sync\|_out\|_sse\)\?\)\>/\1_mutant/g' mutant/bhr_jeq_frame_$name.sv > renamed/bhr_jeq_frame_${name}_mutant.sv; done
! sed -e 's/\<\(bhr_jeq_frame\(_fifo\|_sync\|_out\|_sse\)\?\)\>/\1_mutant/g' mutant/bhr_jeq_frame.sv > renamed/bhr_jeq_frame_mutant.sv
read_slang -D SYNTHESIS -I . bhr_jeq_pkg.sv bhr_jeq_frame_pkg.sv orig/bhr_jeq_frame_fifo.sv orig/bhr_jeq_frame_sync.sv orig/bhr_jeq_frame_out.sv orig/bhr_jeq_frame_sse.sv orig/bhr_jeq_frame.sv renamed/bhr_jeq_frame_fifo_mutant.sv renamed/bhr_jeq_frame_sync_mutant.sv renamed/bhr_jeq_frame_out_mutant.sv renamed/bhr_jeq_frame_sse_mutant.sv renamed/bhr_jeq_frame_mutant.sv m064_frame_check.sv --top m064_frame_check
prep -top m064_frame_check

[files]
bhr_assert.svh ../../rtl_orig/lib/bhr_assert.svh
bhr_jeq_pkg.sv ../../rtl_orig/bhr_jeq_pkg.sv
bhr_jeq_frame_pkg.sv ../../rtl_orig/bhr_jeq_frame_pkg.sv
orig/bhr_jeq_frame_fifo.sv ../../rtl_orig/bhr_jeq_frame_fifo.sv
orig/bhr_jeq_frame_sync.sv ../../rtl_orig/bhr_jeq_frame_sync.sv
orig/bhr_jeq_frame_out.sv ../../rtl_orig/bhr_jeq_frame_out.sv
orig/bhr_jeq_frame_sse.sv ../../rtl_orig/bhr_jeq_frame_sse.sv
orig/bhr_jeq_frame.sv ../../rtl_orig/bhr_jeq_frame.sv
mutant/bhr_assert.svh ../../rtl/lib/bhr_assert.svh
mutant/bhr_jeq_pkg.sv ../../rtl/bhr_jeq_pkg.sv
mutant/bhr_jeq_frame_pkg.sv ../../rtl/bhr_jeq_frame_pkg.sv
mutant/bhr_jeq_frame_fifo.sv ../../rtl/bhr_jeq_frame_fifo.sv
mutant/bhr_jeq_frame_sync.sv ../../rtl/bhr_jeq_frame_sync.sv
mutant/bhr_jeq_frame_out.sv ../../rtl/bhr_jeq_frame_out.sv
mutant/bhr_jeq_frame_sse.sv ../../rtl/bhr_jeq_frame_sse.sv
mutant/bhr_jeq_frame.sv ../../rtl/bhr_jeq_frame.sv
m064_frame_check.sv
