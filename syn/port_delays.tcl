# Port budgets of a layout piece

# Every port of a piece is launched or captured by a flop on the same clock tree in the chip.
# Before the tree is built the budgets are taken from the ideal clock edge. Once it is built,
# syn/port_latency.tcl passes one reference pin, the clock pin of the earliest flop of the
# piece's own tree, and two skews measured at every corner: late_skew, the largest latency of
# the tree less the reference pin's, and early_skew, the reference pin's less the smallest.
# OpenSTA keeps one reference pin per port and clock edge, so every check is taken from the
# same pin and the skew moves each one to its own flop: an input leaves the latest flop for
# setup and the earliest for hold, and an output is captured by the earliest flop for setup and
# the latest for hold. Each skew is the largest over the corners, which leaves every check at
# least as hard as at its own flop.
proc crz_port_delays {clock_period reference_pin late_skew early_skew} {
  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  set reference {}
  if {$reference_pin ne ""} {
    set reference [list -reference_pin [get_pins $reference_pin]]
  }

  # Apply 30 % of the period to the far side's logic and 5 % as its clock-to-output delay
  set_input_delay -max [expr {$clock_period * 0.30 + $late_skew}] -clock clk {*}$reference \
    $inputs
  set_input_delay -min [expr {$clock_period * 0.05 - $early_skew}] -clock clk {*}$reference \
    $inputs
  set_output_delay -max [expr {$clock_period * 0.30 + $early_skew}] -clock clk {*}$reference \
    $outputs
  set_output_delay -min [expr {$clock_period * 0.05 - $late_skew}] -clock clk {*}$reference \
    $outputs

  # Split the period where a port path crosses a unit boundary combinationally
  if {[info exists ::env(PORT_BUDGETS)]} {
    foreach {pattern direction share} $::env(PORT_BUDGETS) {
      if {$direction eq "in"} {
        set_input_delay -max [expr {$clock_period * $share + $late_skew}] -clock clk \
          {*}$reference [get_ports $pattern]
      } else {
        set_output_delay -max [expr {$clock_period * $share + $early_skew}] -clock clk \
          {*}$reference [get_ports $pattern]
      }
    }
  }
}
