[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12
timeout 290

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I . --blackboxed-module bhr_jeq_pd --blackboxed-module bhr_jeq_zps bhr_jeq_pkg.sv bhr_jeq_pd.sv bhr_jeq_zps.sv bhr_jeq_timing.sv bhr_jeq_timing_check.sv --top bhr_jeq_timing_check
cutpoint -blackbox
prep -flatten -top bhr_jeq_timing_check

[files]
../rtl/bhr_jeq_pkg.sv
../rtl/lib/bhr_assert.svh
../rtl/bhr_jeq_pd.sv
../rtl/bhr_jeq_zps.sv
../rtl/bhr_jeq_timing.sv
bhr_jeq_timing_check.sv
