`verilator_config

// Count no lines or branches of the testbenches and models, which the report leaves out
// anyway, because counters in their large tasks slow the C++ compile of every testbench
coverage_off -file "dv/*"
coverage_off -file "scripts/*"
