`verilator_config
// The upset writes of the testbench drive every control flop beside its own always block
lint_off -rule MULTIDRIVEN -file "*" -match "*upset_write.svh*"

// The generated upset writes are testbench code and stay uninstrumented
coverage_off -file "*/upset_write.svh"
