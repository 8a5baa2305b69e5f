`verilator_config

// Line and branch coverage of the RTL only. Cover points of the testbench stay
// in, because they are user coverage.
coverage_off -file "dv/*"
