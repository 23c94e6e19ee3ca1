// Equalizer sources, packages first
rtl/bhr_jeq_pkg.sv
rtl/lib/bhr_rst_sync.sv
rtl/bhr_jeq_cfg.sv
rtl/bhr_jeq.sv
