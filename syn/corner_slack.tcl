# Worst setup and hold slack of the routed block at every corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

foreach corner $::env(CORNERS) {
  foreach kind {max min} {
    set paths [find_timing_paths -path_delay $kind -corner $corner -group_path_count 1]
    if {[llength $paths] == 0} {
      puts "corner_slack $corner $kind none"
    } else {
      puts "corner_slack $corner $kind [get_property [lindex $paths 0] slack]"
    }
  }
}
