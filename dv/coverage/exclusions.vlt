`verilator_config

// Keep the simulator's name off the start of a comment line, because it is read as a pragma.

// Bound assertion checkers are verification code. Their assertions run in every test and fail it
// when they fire.
coverage_off -file "rtl/*/*_checker.sv"

// Simulation models of the PDK's SRAM macros. Synthesis places the macros instead.
coverage_off -file "rtl/ram/sim/*"

// Constant functions behind localparams (the RAM wrappers' macro shape, the zone reset values).
// They are evaluated during elaboration, so no simulation can count them. The line ranges must
// follow the functions when their files change.
coverage_off -file "rtl/ram/crz_ram_1r1w.sv" -lines 21-65
coverage_off -file "rtl/ram/crz_ram_sp.sv" -lines 20-80
coverage_off -file "rtl/control/crz_control_unpack.sv" -lines 16-47
