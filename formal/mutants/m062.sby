[tasks]
prove pair
cover pair
fir filter
fir_cover filter

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 4
fir: mode prove
fir_cover: mode cover
fir_cover: depth 8
timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla
fir: abc pdr
fir_cover: smtbmc bitwuzla

[script]
pair: ! cmp bhr_jeq_pkg.sv mutant/bhr_jeq_pkg.sv
pair: ! cmp bhr_jeq_pd.sv mutant/bhr_jeq_pd.sv
pair: ! sed -i 's/\<bhr_jeq_\(timing\|zps\|pd\)\>/&_mutant/g' mutant/bhr_jeq_timing.sv mutant/bhr_jeq_zps.sv mutant/bhr_jeq_pd.sv
pair: read_slang -D SYNTHESIS -D FORMAL --blackboxed-module bhr_jeq_pd_mutant -I . bhr_jeq_pkg.sv bhr_jeq_pd.sv bhr_jeq_zps.sv bhr_jeq_timing.sv mutant/bhr_jeq_pd.sv mutant/bhr_jeq_zps.sv mutant/bhr_jeq_timing.sv m062_check.sv --top m062_check
pair: cutpoint -blackbox
pair: prep -flatten -top m062_check
filter: read_slang -D SYNTHESIS -D FORMAL -I . mutant/bhr_jeq_pkg.sv mutant/bhr_jeq_interp_pkg.sv mutant/bhr_jeq_interp.sv mutant/bhr_jeq_fir.sv m062_fir_check.sv --top m062_fir_check
filter: prep -flatten -top m062_fir_check

[files]
bhr_assert.svh ../../rtl_orig/lib/bhr_assert.svh
bhr_jeq_pkg.sv ../../rtl_orig/bhr_jeq_pkg.sv
bhr_jeq_pd.sv ../../rtl_orig/bhr_jeq_pd.sv
bhr_jeq_zps.sv ../../rtl_orig/bhr_jeq_zps.sv
bhr_jeq_timing.sv ../../rtl_orig/bhr_jeq_timing.sv
mutant/bhr_jeq_pkg.sv ../../rtl/bhr_jeq_pkg.sv
mutant/bhr_jeq_interp_pkg.sv ../../rtl/bhr_jeq_interp_pkg.sv
mutant/bhr_jeq_interp.sv ../../rtl/bhr_jeq_interp.sv
mutant/bhr_jeq_fir.sv ../../rtl/bhr_jeq_fir.sv
mutant/bhr_jeq_pd.sv ../../rtl/bhr_jeq_pd.sv
mutant/bhr_jeq_zps.sv ../../rtl/bhr_jeq_zps.sv
mutant/bhr_jeq_timing.sv ../../rtl/bhr_jeq_timing.sv
m062_check.sv
m062_fir_check.sv
