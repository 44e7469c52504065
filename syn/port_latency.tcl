# Port budgets on the built clock tree

# Measure the piece's own tree right after it is built and take every port budget from it
# (syn/port_delays.tcl), so that the repair of clock-tree synthesis and every later step time
# each port against a flop of the same tree at each corner
source [file join [file dirname [info script]] port_delays.tcl]
rename clock_tree_synthesis piece_clock_tree_synthesis

# Read the smallest and largest rising-edge latency of one corner and their pins
proc crz_tree_latency {scene} {
  set scene_option [expr {$scene eq "" ? {} : [list -scenes $scene]}]
  set command [list report_clock_latency -clock [get_clocks clk] -digits 3 {*}$scene_option]
  with_output_to_variable report $command
  set found {}
  foreach line [split $report "\n"] {
    if {[string match "fall*" [string trim $line]]} {
      break
    }
    if {[regexp {^\s*([-0-9.]+)\s+network latency\s+(\S+)\s*$} $line -> value pin]} {
      lappend found $pin $value
    }
  }
  if {[llength $found] != 4} {
    error "port_latency: no rising-edge latency pins for corner '$scene' of clock clk"
  }
  return $found
}

# Read the latency of one clock pin at one corner from a path that its flop launches
proc crz_pin_latency {pin scene} {
  set scene_option [expr {$scene eq "" ? {} : [list -scenes $scene]}]
  set command [list report_checks -from [get_pins $pin] -path_delay max -format full_clock \
    -digits 3 {*}$scene_option]
  with_output_to_variable report $command
  foreach line [split $report "\n"] {
    if {[regexp {^\s*[-0-9.]+\s+([-0-9.]+)\s+\^\s+(\S+)\s} $line -> time name] && $name eq $pin} {
      return $time
    }
  }
  return ""
}

proc crz_tree_port_delays {} {
  # Take the earliest flop of the first corner as the reference
  set scenes [expr {[info exists ::env(CORNERS)] ? $::env(CORNERS) : [list ""]}]
  set reference_pin [lindex [crz_tree_latency [lindex $scenes 0]] 0]

  # Measure both skews against the reference at every corner
  set late_skew 0.0
  set early_skew 0.0
  foreach scene $scenes {
    lassign [crz_tree_latency $scene] early_pin early late_pin late
    set reference [expr {$early_pin eq $reference_pin ? $early :
      [crz_pin_latency $reference_pin $scene]}]

    # Bound the reference by the whole tree when no path shows its latency
    if {$reference eq ""} {
      set late_skew [expr {max($late_skew, $late - $early)}]
      set early_skew [expr {max($early_skew, $late - $early)}]
      puts [format "port_latency: corner %s, earliest %s %.1f ps, latest %s %.1f ps, reference not measured" \
        $scene $early_pin $early $late_pin $late]
      continue
    }
    set late_skew [expr {max($late_skew, $late - $reference)}]
    set early_skew [expr {max($early_skew, $reference - $early)}]
    puts [format "port_latency: corner %s, earliest %s %.1f ps, latest %s %.1f ps, reference %.1f ps" \
      $scene $early_pin $early $late_pin $late $reference]
  }

  # Replace the ideal-edge budgets
  unset_input_delay -clock clk [all_inputs -no_clocks]
  unset_output_delay -clock clk [all_outputs]
  set clock_period [get_property [get_clocks clk] period]
  crz_port_delays $clock_period $reference_pin $late_skew $early_skew
  puts [format "port_latency: ports timed from %s, late skew %.1f ps, early skew %.1f ps" \
    $reference_pin $late_skew $early_skew]
}

proc clock_tree_synthesis { args } {
  piece_clock_tree_synthesis {*}$args
  set_propagated_clock [get_clocks clk]
  estimate_parasitics -placement
  crz_tree_port_delays
}

# Lift the buffer cap of the repair as well where the piece asks for it
if {[info exists ::env(UNCAPPED_REPAIR)] && $::env(UNCAPPED_REPAIR) ne ""} {
  source [file join [file dirname [info script]] repair_buffers.tcl]
}
