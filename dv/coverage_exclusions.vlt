`verilator_config

// Testbenches and macro models are not design code.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
