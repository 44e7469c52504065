# Cierzo-RDC timing constraints (ASAP7 units: ps)

set clk_period 2353
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# The phase code may move by PHASE_STEP_MAX = 2 x LANES codes of 1/128 T in one clock of LANES
# bits, which shortens a period by 16/1024 of it in both builds (36.8 ps). A frequency offset
# of 1000 ppm takes 2.4 ps more. The sum, rounded up to 40 ps, is kept as setup uncertainty.
set phase_step [expr {16.0 / 1024}]
set frequency_offset 0.001
set_clock_uncertainty -setup [expr {ceil($clk_period * ($phase_step + $frequency_offset))}] \
  [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port budgets, measured from the edge at which the far-side flop sees the clock. The budgets and
# the per-piece list PORT_BUDGETS (port pattern, in or out, far side's share of the period, for a
# port path that crosses a unit boundary combinationally) are in syn/port_delays.tcl, which
# syn/port_latency.tcl applies again once the clock tree is built. The flow reads a copy of this file,
# so config.mk names the budget file in PORT_DELAYS_TCL.
source $::env(PORT_DELAYS_TCL)
crz_port_delays $clk_period "" 0.0 0.0

# Drive every input from an x2 buffer and load every output with the wire to the next unit and
# its input pin: 50 um of M4 at 0.19 fF/um and a pin, 10 fF
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 10 [all_outputs]
