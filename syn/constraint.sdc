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

# Every port of a layout piece is launched or captured by a flop on the same clock tree in the
# chip, so the ports are timed against a virtual clock (clk_ports) that stands for that tree.
# Before clock-tree synthesis both clocks are ideal with no latency. After it, syn/port_latency.tcl
# sets the smallest and largest insertion delay of the piece's own tree as the early and late
# source latency of clk_ports, so a port sees the clock edge when its far-side flop would.
create_clock -name clk_ports -period $clk_period
set_clock_uncertainty -setup [expr {ceil($clk_period * ($phase_step + $frequency_offset))}] \
  [get_clocks clk_ports]
set_clock_uncertainty -hold 10 [get_clocks clk_ports]

# Port budgets, measured from the far-side clock edge. An input arrives at most 30 % of the
# period after it (clock-to-output delay and the far side's logic) and at least 5 % after it (the
# clock-to-output delay of an ASAP7 flop with a short wire, 118 ps). An output is captured with
# 30 % of the period left for the far side's logic and with no hold time beyond 5 %.
set input_max 0.30
set input_min 0.05
set output_max 0.30
set output_min 0.05
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max [expr {$clk_period * $input_max}] -clock clk_ports $inputs
set_input_delay -min [expr {$clk_period * $input_min}] -clock clk_ports $inputs
set_output_delay -max [expr {$clk_period * $output_max}] -clock clk_ports $outputs
set_output_delay -min [expr {$clk_period * $output_min}] -clock clk_ports $outputs

# A piece whose port path crosses a unit boundary combinationally in the chip splits the period
# with the far side by the logic that each side holds in the group synthesis. PORT_BUDGETS lists
# port pattern, direction (in or out) and the far side's share of the period; config.mk gives
# each such piece's list with its reason.
if {[info exists ::env(PORT_BUDGETS)]} {
  foreach {pattern direction share} $::env(PORT_BUDGETS) {
    if {$direction eq "in"} {
      set_input_delay -max [expr {$clk_period * $share}] -clock clk_ports [get_ports $pattern]
    } else {
      set_output_delay -max [expr {$clk_period * $share}] -clock clk_ports [get_ports $pattern]
    }
  }
}
