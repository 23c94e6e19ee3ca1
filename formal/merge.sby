[tasks]
full_bmc_full full bmc
window8_bmc window8 bmc
window8_cover window8 cover

[options]
bmc: mode bmc
full: depth 68
window8_bmc: depth 18
window8_cover: depth 26
cover: mode cover
timeout 900

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
window8: ! sed -e 's/WIN_BITS = 64;/WIN_BITS = 8;/' -e 's/WIN_IDX_W = 6;/WIN_IDX_W = 3;/' -e 's/WIN_LEN_W = 7;/WIN_LEN_W = 4;/' bhr_pkg.sv > bhr_pkg_window8.sv
window8: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg_window8.sv bhr_merge_fifo.sv bhr_merge.sv bhr_merge_check.sv --top bhr_merge_check -G SlotSpacing=8
full: read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg.sv bhr_merge_fifo.sv bhr_merge.sv bhr_merge_check.sv --top bhr_merge_check -G SlotSpacing=64
prep -top bhr_merge_check

[files]
../rtl/bhr_pkg.sv
../rtl/lib/bhr_assert.svh
../rtl/bhr_merge_fifo.sv
../rtl/bhr_merge.sv
bhr_merge_check.sv
