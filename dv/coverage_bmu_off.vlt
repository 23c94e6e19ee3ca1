// Coverage of the branch metric unit outside its own testbench
`verilator_config

// The BMU's lines and branches are measured in tb_bmu alone. In tb_top and tb_lane its eight
// and four instances, each with 32 pattern units, are built without coverage points, because
// their counters made these two builds take most of make coverage. The BMU declares no cover
// property, so no cover point is lost.
coverage_off -file "*rtl/bhr_bmu.sv"
coverage_off -file "*rtl/bhr_bmu_pattern.sv"
