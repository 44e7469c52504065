`verilator_config

// Bound assertion checkers are verification code. Their assertions run in every test and fail it
// when they fire.
coverage_off -file "rtl/*/*_checker.sv"

// Simulation models of the PDK's SRAM macros. Synthesis places the macros instead.
coverage_off -file "rtl/ram/sim/*"
