rtl/bhr_pkg.sv
rtl/lib/bhr_rst_sync.sv
rtl/lib/bhr_ram_1r1w.sv
rtl/bhr_bmu_pattern.sv
rtl/bhr_bmu.sv
