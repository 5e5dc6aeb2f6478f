`verilator_config
// Count only the RTL: testbenches, checkers and cover modules stay uninstrumented
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
