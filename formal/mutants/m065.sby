[tasks]
vit: induct viterbi
vit_full: induct viterbi
flow: induct
delay: pdr
order: pdr
taken: pdr
detect: induct
sync: induct
output: induct
sums: induct
registers: induct
gradients: induct

[options]
mode prove
induct: depth 1
timeout 900

[engines]
induct: smtbmc bitwuzla
pdr: abc pdr

[script]
viterbi: ! sed -e 's/^module bhr_jeq_vit$/module bhr_jeq_vit_mutant/' bhr_jeq_vit_mutated.sv > bhr_jeq_vit_mutant.sv
vit: read_slang -D SYNTHESIS -D FORMAL -I . --blackboxed-module bhr_jeq_vit_branch --blackboxed-module bhr_jeq_vit_acs --blackboxed-module bhr_jeq_vit_surv bhr_jeq_pkg.sv bhr_jeq_frame_pkg.sv m065_relations.sv bhr_jeq_vit_branch.sv bhr_jeq_vit_acs.sv bhr_jeq_vit_surv.sv bhr_jeq_vit.sv bhr_jeq_vit_mutant.sv m065_vit.sv --top m065_vit -G CutInner=1
vit: cutpoint -blackbox
vit_full: read_slang -D SYNTHESIS -D FORMAL -I . bhr_jeq_pkg.sv bhr_jeq_frame_pkg.sv m065_relations.sv bhr_jeq_vit_branch.sv bhr_jeq_vit_acs.sv bhr_jeq_vit_surv.sv bhr_jeq_vit.sv bhr_jeq_vit_mutant.sv m065_vit.sv --top m065_vit -G CutInner=0
viterbi: prep -flatten -top m065_vit
flow: read_slang -D SYNTHESIS -D FORMAL -I . --blackboxed-module bhr_jeq_vit_branch --blackboxed-module bhr_jeq_vit_acs --blackboxed-module bhr_jeq_vit_surv bhr_jeq_pkg.sv bhr_jeq_vit_branch.sv bhr_jeq_vit_acs.sv bhr_jeq_vit_surv.sv bhr_jeq_vit.sv m065_flow.sv --top m065_flow
flow: cutpoint -blackbox
flow: prep -flatten -top m065_flow
delay: read_slang -D SYNTHESIS -D FORMAL -I . bhr_jeq_pkg.sv bhr_jeq_interp_pkg.sv bhr_jeq_interp.sv bhr_jeq_fir.sv m065_delay.sv --top m065_delay
delay: prep -flatten -top m065_delay
order: read_slang -D SYNTHESIS -D FORMAL -I . --blackboxed-module bhr_jeq_pd --blackboxed-module bhr_jeq_zps bhr_jeq_pkg.sv bhr_jeq_pd.sv bhr_jeq_zps.sv bhr_jeq_timing.sv m065_order.sv --top m065_order
order: cutpoint -blackbox
order: cutpoint m065_order/w:u_timing.held
order: prep -flatten -top m065_order
taken: read_slang -D SYNTHESIS -D FORMAL -I . --blackboxed-module bhr_jeq_pd --blackboxed-module bhr_jeq_zps bhr_jeq_pkg.sv bhr_jeq_pd.sv bhr_jeq_zps.sv bhr_jeq_timing.sv m065_taken.sv --top m065_taken
taken: cutpoint -blackbox
taken: cutpoint m065_taken/w:u_timing.held
taken: prep -flatten -top m065_taken
detect: read_slang -D SYNTHESIS -D FORMAL -I . bhr_jeq_pkg.sv bhr_jeq_frame_pkg.sv m065_relations.sv bhr_jeq_pd.sv m065_detect.sv --top m065_detect
detect: prep -flatten -top m065_detect
sync: read_slang -D SYNTHESIS -D FORMAL -I . bhr_jeq_pkg.sv bhr_jeq_frame_pkg.sv m065_relations.sv bhr_jeq_frame_sync.sv m065_sync.sv --top m065_sync
sync: prep -flatten -top m065_sync
output: read_slang -D SYNTHESIS -D FORMAL -I . bhr_jeq_pkg.sv bhr_jeq_frame_pkg.sv m065_relations.sv bhr_jeq_frame_fifo.sv bhr_jeq_frame_out.sv m065_output.sv --top m065_output
output: prep -flatten -top m065_output
sums: read_slang -D SYNTHESIS -D FORMAL -I . bhr_jeq_pkg.sv bhr_jeq_frame_pkg.sv m065_relations.sv bhr_jeq_frame_sse.sv m065_sums.sv --top m065_sums
sums: prep -flatten -top m065_sums
registers: read_slang -D SYNTHESIS -D FORMAL -I . bhr_jeq_pkg.sv bhr_jeq_frame_pkg.sv m065_relations.sv bhr_jeq_csr_counter.sv bhr_jeq_csr.sv m065_registers.sv --top m065_registers
registers: prep -flatten -top m065_registers
gradients: read_slang -D SYNTHESIS -D FORMAL -I . bhr_jeq_pkg.sv bhr_jeq_frame_pkg.sv m065_relations.sv bhr_ram_1r1w.sv bhr_jeq_lms_grad.sv m065_gradients.sv --top m065_gradients
gradients: cutpoint m065_gradients/w:u_orig.grad_3_q m065_gradients/w:u_mutant.grad_3_q
gradients: prep -flatten -top m065_gradients

[files]
../../rtl_orig/bhr_jeq_pkg.sv
../../rtl_orig/bhr_jeq_interp_pkg.sv
../../rtl_orig/bhr_jeq_frame_pkg.sv
../../rtl_orig/lib/bhr_assert.svh
../../rtl_orig/lib/bhr_ram_1r1w.sv
../../rtl_orig/bhr_jeq_zps.sv
../../rtl_orig/bhr_jeq_pd.sv
../../rtl_orig/bhr_jeq_timing.sv
../../rtl_orig/bhr_jeq_interp.sv
../../rtl_orig/bhr_jeq_fir.sv
../../rtl_orig/bhr_jeq_lms_grad.sv
../../rtl_orig/bhr_jeq_vit_branch.sv
../../rtl_orig/bhr_jeq_vit_acs.sv
../../rtl_orig/bhr_jeq_vit_surv.sv
../../rtl_orig/bhr_jeq_vit.sv
bhr_jeq_vit_mutated.sv ../../rtl/bhr_jeq_vit.sv
../../rtl_orig/bhr_jeq_frame_fifo.sv
../../rtl_orig/bhr_jeq_frame_sync.sv
../../rtl_orig/bhr_jeq_frame_out.sv
../../rtl_orig/bhr_jeq_frame_sse.sv
../../rtl_orig/bhr_jeq_csr_counter.sv
../../rtl_orig/bhr_jeq_csr.sv
m065_relations.sv
m065_vit.sv
m065_flow.sv
m065_delay.sv
m065_order.sv
m065_taken.sv
m065_detect.sv
m065_sync.sv
m065_output.sv
m065_sums.sv
m065_registers.sv
m065_gradients.sv
