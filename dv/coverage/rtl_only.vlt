`verilator_config

// only the design is measured, so testbenches, memory models and bound
// checkers stay uninstrumented; cover properties are user points and remain
coverage_off -file "*dv/*"
coverage_off -file "*rtl/*_checker.sv"
