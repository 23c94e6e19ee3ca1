[tasks]
compare invariant
spread invariant
cover cover

[options]
invariant: mode prove
invariant: depth 1
cover: mode cover
cover: depth 8
timeout 600

[engines]
smtbmc bitwuzla

[script]
compare: read_slang -D SYNTHESIS -D FORMAL -I . bhr_jeq_pkg.sv bhr_jeq_vit_acs.sv bhr_jeq_vit_check.sv --top bhr_jeq_vit_check -G MetricWidth=6 -G CostCap=3 -G SpreadProof=1 -G CompareProof=2
spread: read_slang -D SYNTHESIS -D FORMAL -I . bhr_jeq_pkg.sv bhr_jeq_vit_acs.sv bhr_jeq_vit_check.sv --top bhr_jeq_vit_check -G MetricWidth=6 -G CostCap=3 -G SpreadProof=2 -G CompareProof=1
cover: read_slang -D SYNTHESIS -D FORMAL -I . bhr_jeq_pkg.sv bhr_jeq_vit_acs.sv bhr_jeq_vit_check.sv --top bhr_jeq_vit_check -G MetricWidth=6 -G CostCap=3 -G SpreadProof=0 -G CompareProof=0
prep -top bhr_jeq_vit_check

[files]
../rtl/bhr_jeq_pkg.sv
../rtl/lib/bhr_assert.svh
../rtl/bhr_jeq_vit_acs.sv
bhr_jeq_vit_check.sv
