[tasks]
prove

[options]
mode prove
depth 1
timeout 290

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I . --blackboxed-module fakeregfile_64x64 bhr_pkg.sv bhr_conv_pkg.sv fakeregfile_64x64.sv bhr_ram_1r1w.sv bhr_coef_conv.sv bhr_coef_init.sv bhr_coef_access.sv bhr_coef_live.sv bhr_coef_status.sv bhr_coef.sv bhr_coef_check.sv --top bhr_coef_check
cutpoint -blackbox
prep -flatten -top bhr_coef_check

[files]
../rtl/bhr_pkg.sv
../rtl/bhr_conv_pkg.sv
../rtl/lib/bhr_assert.svh
../rtl/lib/bhr_ram_1r1w.sv
../dv/models/fakeregfile_64x64.sv
../rtl/bhr_coef_conv.sv
../rtl/bhr_coef_init.sv
../rtl/bhr_coef_access.sv
../rtl/bhr_coef_live.sv
../rtl/bhr_coef_status.sv
../rtl/bhr_coef.sv
bhr_coef_check.sv
