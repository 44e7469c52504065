# Port budgets of a layout piece

# Every port of a piece is launched or captured by a flop on the same clock tree in the chip.
# Before the tree is built the budgets are taken from the ideal clock edge. Once it is built,
# syn/port_latency.tcl passes the clock pins of the earliest and the latest flop of the piece's
# own tree, and each budget is taken from the edge at one of them, at every corner: an input
# leaves the latest flop for setup and the earliest for hold, and an output is captured by the
# earliest flop for setup and the latest for hold.
proc crz_port_delays {clock_period early_pin late_pin} {
  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  set early {}
  set late {}
  if {$early_pin ne ""} {
    set early [list -reference_pin [get_pins $early_pin]]
    set late [list -reference_pin [get_pins $late_pin]]
  }

  # Apply 30 % of the period to the far side's logic and 5 % as its clock-to-output delay
  set_input_delay -max [expr {$clock_period * 0.30}] -clock clk {*}$late $inputs
  set_input_delay -min [expr {$clock_period * 0.05}] -clock clk {*}$early $inputs
  set_output_delay -max [expr {$clock_period * 0.30}] -clock clk {*}$early $outputs
  set_output_delay -min [expr {$clock_period * 0.05}] -clock clk {*}$late $outputs

  # Split the period where a port path crosses a unit boundary combinationally
  if {[info exists ::env(PORT_BUDGETS)]} {
    foreach {pattern direction share} $::env(PORT_BUDGETS) {
      if {$direction eq "in"} {
        set_input_delay -max [expr {$clock_period * $share}] -clock clk {*}$late \
          [get_ports $pattern]
      } else {
        set_output_delay -max [expr {$clock_period * $share}] -clock clk {*}$early \
          [get_ports $pattern]
      }
    }
  }
}
