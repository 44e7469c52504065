`verilator_config

// Interfaces carry clk for the checkers bound to them, so it is unused in most of them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loops/crz_acq_est_if.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loops/crz_loop_err_if.sv" -match "*'clk'*"

// Package constants are shared by every unit and each build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/crz_pkg.sv"

// The loops read only the sync event; nothing reads the preamble and sector-end events.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/crz_acq_if.sv" -match "*not used: '*'"


// The decoder holds two jobs and stops each on its own slot line, so the shared line has no reader.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/crz_dec_job_if.sv" -match "*'stop'*"

// A RAM of power-of-two depth has no address past its end, so its address checker reads nothing.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/crz_ram_checker.sv" -match "*not used: '*'"
