[tasks]
equal
busy

[options]
equal: mode prove
equal: depth 4
busy: mode bmc
busy: depth 5
timeout 1100

[engines]
equal: smtbmc bitwuzla
busy: smtbmc bitwuzla

[script]
equal: ! sed -e 's/\<bhr_ingress_intake\>/bhr_ingress_intake_mutant/' -e 's/\<bhr_ingress_sched\>/bhr_ingress_sched_mutant/' -e 's/\<m009_pair\>/m009_pair_mutant/' mutant/bhr_ingress_intake.sv mutant/bhr_ingress_sched.sv m009_pair.sv > mutant_pair.sv
equal: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_ingress_intake.sv bhr_ingress_sched.sv m009_pair.sv mutant_pair.sv m009_check.sv --top m009_check
equal: prep -flatten -top m009_check
busy: read_slang -D SYNTHESIS -D FORMAL -I . --blackboxed-module fakeregfile_64x64 bhr_pkg.sv bhr_conv_pkg.sv fakeregfile_64x64.sv bhr_ram_1r1w.sv bhr_coef_conv.sv bhr_coef_init.sv bhr_coef_access.sv bhr_coef_live.sv bhr_coef_status.sv bhr_coef.sv m009_busy_check.sv --top m009_busy_check
busy: cutpoint -blackbox
busy: prep -flatten -top m009_busy_check

[files]
bhr_pkg.sv ../../rtl_orig/bhr_pkg.sv
bhr_assert.svh ../../rtl_orig/lib/bhr_assert.svh
bhr_ingress_intake.sv ../../rtl_orig/bhr_ingress_intake.sv
bhr_ingress_sched.sv ../../rtl_orig/bhr_ingress_sched.sv
mutant/bhr_ingress_intake.sv ../../rtl/bhr_ingress_intake.sv
mutant/bhr_ingress_sched.sv ../../rtl/bhr_ingress_sched.sv
bhr_conv_pkg.sv ../../rtl/bhr_conv_pkg.sv
bhr_ram_1r1w.sv ../../rtl/lib/bhr_ram_1r1w.sv
fakeregfile_64x64.sv ../../dv/models/fakeregfile_64x64.sv
bhr_coef_conv.sv ../../rtl/bhr_coef_conv.sv
bhr_coef_init.sv ../../rtl/bhr_coef_init.sv
bhr_coef_access.sv ../../rtl/bhr_coef_access.sv
bhr_coef_live.sv ../../rtl/bhr_coef_live.sv
bhr_coef_status.sv ../../rtl/bhr_coef_status.sv
bhr_coef.sv ../../rtl/bhr_coef.sv
m009_pair.sv
m009_check.sv
m009_busy_check.sv
