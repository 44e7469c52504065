`verilator_config

// Interfaces carry clk for the checkers bound to them, so it is unused in most of them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*" -match "*'clk'*"

// Package constants are shared by every unit and each build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/crz_pkg.sv"
