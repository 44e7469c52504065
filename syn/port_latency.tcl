# Port clock latency from the built clock tree

# Measure the insertion delay of the piece's clock tree right after it is built, and give it to
# the virtual port clock as its early and late source latency, so that the repair of clock-tree
# synthesis and every later step time the ports against flops of the same tree
rename clock_tree_synthesis piece_clock_tree_synthesis

proc clock_tree_synthesis { args } {
  piece_clock_tree_synthesis {*}$args
  set_propagated_clock [get_clocks clk]
  estimate_parasitics -placement

  # Read the smallest and largest latency of the rise and fall edges
  with_output_to_variable latency_report { report_clock_latency -clock [get_clocks clk] }
  set early {}
  set late {}
  foreach line [split $latency_report "\n"] {
    if {[regexp {^\s*([-0-9.]+)\s+([-0-9.]+)\s+latency\s*$} $line -> low high]} {
      lappend early $low
      lappend late $high
    }
  }
  if {[llength $early] == 0} {
    error "port_latency: no clock latency in the report of clock clk"
  }
  set early [tcl::mathfunc::min {*}$early]
  set late [tcl::mathfunc::max {*}$late]
  set_clock_latency -source -early $early [get_clocks clk_ports]
  set_clock_latency -source -late $late [get_clocks clk_ports]
  puts "port_latency: clk_ports source latency early $early ps, late $late ps"
}

# Lift the buffer cap of the repair as well where the piece asks for it
if {[info exists ::env(UNCAPPED_REPAIR)] && $::env(UNCAPPED_REPAIR) ne ""} {
  source [file join [file dirname [info script]] repair_buffers.tcl]
}
