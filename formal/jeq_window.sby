[tasks]
window32_bmc window32 bmc

[options]
bmc: mode bmc
bmc: depth 10
timeout 290

[engines]
abc bmc3

[script]
window32: ! sed -e 's/WINDOW_DEPTH = 128;/WINDOW_DEPTH = 32;/' -e 's/WINDOW_ADDR_W = 7;/WINDOW_ADDR_W = 5;/' bhr_jeq_pkg.sv > bhr_jeq_pkg_window32.sv
window32: read_slang -D SYNTHESIS -D FORMAL -I . --blackboxed-module bhr_jeq_pd --blackboxed-module bhr_jeq_zps bhr_jeq_pkg_window32.sv bhr_jeq_pd.sv bhr_jeq_zps.sv bhr_jeq_intake.sv bhr_jeq_timing.sv bhr_jeq_timing_check.sv bhr_jeq_window_check.sv --top bhr_jeq_window_check -G MaxDelay=3
cutpoint -blackbox
prep -flatten -top bhr_jeq_window_check

[files]
../rtl/bhr_jeq_pkg.sv
../rtl/lib/bhr_assert.svh
../rtl/bhr_jeq_pd.sv
../rtl/bhr_jeq_zps.sv
../rtl/bhr_jeq_intake.sv
../rtl/bhr_jeq_timing.sv
bhr_jeq_timing_check.sv
bhr_jeq_window_check.sv
