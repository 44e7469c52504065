`verilator_config

// Interfaces carry clk for the checkers bound to them, so it is unused in most of them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*" -match "*'clk'*"

// Package constants are shared by every unit and each build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/crz_pkg.sv"

// The closed gain and timing loops that read the acquisition events are not built yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/crz_acq_if.sv" -match "*not used: '*'"

// LMS adaptation and loop freezes, which read these controls, are not built yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/crz_cfg_if.sv" -match "*'glb'*"

// The decoder holds two jobs and stops each on its own slot line, so the shared line has no reader.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/crz_dec_job_if.sv" -match "*'stop'*"
