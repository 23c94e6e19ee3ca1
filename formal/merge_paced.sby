[tasks]
window4_bmc
window4_bmc_full

[options]
mode bmc
window4_bmc: depth 16
window4_bmc_full: depth 20
~window4_bmc_full: timeout 290
window4_bmc_full: timeout 3600

[engines]
abc bmc3

[script]
! sed -e 's/WIN_BITS = 64;/WIN_BITS = 4;/' -e 's/WIN_IDX_W = 6;/WIN_IDX_W = 2;/' -e 's/WIN_LEN_W = 7;/WIN_LEN_W = 3;/' -e '/Per-bit result of the LLR former/,/} bhr_llr_t;/{/logic dec;\|appmag;\|\] y;\|logic erase;\|logic known;\|\] gap;/d}' bhr_pkg.sv > bhr_pkg_window4.sv
read_slang -D SYNTHESIS -D FORMAL -I . bhr_pkg_window4.sv bhr_merge_fifo.sv bhr_merge.sv bhr_merge_check.sv --top bhr_merge_check -G SlotSpacing=4 -G Paced=1
prep -top bhr_merge_check

[files]
../rtl/bhr_pkg.sv
../rtl/lib/bhr_assert.svh
../rtl/bhr_merge_fifo.sv
../rtl/bhr_merge.sv
bhr_merge_check.sv
