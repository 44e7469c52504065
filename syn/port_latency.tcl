# Port budgets on the built clock tree

# Find the earliest and the latest flop of the piece's own tree right after the tree is built, and
# take every port budget from their clock pins, so that the repair of clock-tree synthesis and
# every later step time each port against a flop of the same tree at each corner
source [file join [file dirname [info script]] port_delays.tcl]
rename clock_tree_synthesis piece_clock_tree_synthesis

proc clock_tree_synthesis { args } {
  piece_clock_tree_synthesis {*}$args
  set_propagated_clock [get_clocks clk]
  estimate_parasitics -placement

  # Read the pins of the smallest and largest rising-edge latency
  with_output_to_variable latency_report { report_clock_latency -clock [get_clocks clk] }
  set pins {}
  foreach line [split $latency_report "\n"] {
    if {[regexp {^\s*[-0-9.]+\s+network latency\s+(\S+)\s*$} $line -> pin]} {
      lappend pins $pin
    }
  }
  if {[llength $pins] < 2} {
    error "port_latency: no clock latency pins in the report of clock clk"
  }
  set early_pin [lindex $pins 0]
  set late_pin [lindex $pins 1]

  # Replace the ideal-edge budgets
  unset_input_delay -clock clk [all_inputs -no_clocks]
  unset_output_delay -clock clk [all_outputs]
  set clock_period [get_property [get_clocks clk] period]
  crz_port_delays $clock_period $early_pin $late_pin
  puts "port_latency: ports timed from $early_pin (earliest) and $late_pin (latest)"
}

# Lift the buffer cap of the repair as well where the piece asks for it
if {[info exists ::env(UNCAPPED_REPAIR)] && $::env(UNCAPPED_REPAIR) ne ""} {
  source [file join [file dirname [info script]] repair_buffers.tcl]
}
