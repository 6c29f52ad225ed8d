`verilator_config

// Bound checkers and the coverage writer are not design code
coverage_off -file "*rtl/sva/*"
coverage_off -file "*dv/coverage/*"
