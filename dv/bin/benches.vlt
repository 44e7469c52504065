`verilator_config

// Testbench lines are not reported, so leave them uninstrumented to save compile time. The cover
// modules of dv/coverage stay instrumented.
coverage_off -file "dv/unit/*"
coverage_off -file "dv/tb/*"
coverage_off -file "dv/top/*"
