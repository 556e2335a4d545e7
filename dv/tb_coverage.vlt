`verilator_config
// Coverage counts the design only, so the testbench is not instrumented
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
