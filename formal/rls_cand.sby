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
cover: smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_rls_cand.sv bhr_rls_cand_check.sv --top bhr_rls_cand_check
prep -top bhr_rls_cand_check

[files]
../rtl/bhr_pkg.sv
../rtl/lib/bhr_assert.svh
../rtl/bhr_rls_cand.sv
bhr_rls_cand_check.sv
