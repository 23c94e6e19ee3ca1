`verilator_config

// The last macro tile is padded past WIDTH, and its spare read bits are left open.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/bhr_ram_1r1w.sv" -match "*rdata_padded*"

// The last stage shifts on the clock and drives the asynchronous resets downstream. The
// disable condition of every assertion also counts as a synchronous use of that reset.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/bhr_rst_sync.sv" -match "*sync_q*"

// A unit of the equalizer linted alone uses only part of its package.
lint_off -rule UNUSEDPARAM -file "*rtl/bhr_jeq_pkg.sv"

// A wrapper small enough for registers does not use the macro's address width.
lint_off -rule UNUSEDPARAM -file "*rtl/lib/bhr_ram_1r1w.sv" -match "*MacroAddrWidth*"

// The linter inlines the pattern unit into the BMU in some builds of the whole design, and then
// takes the compress functions of the two modules for declarations in nested scopes.
lint_off -rule VARHIDDEN -file "*rtl/bhr_bmu_pattern.sv" -match "*compress*"
