# Timing and size report of a flow step

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(REPORT_ODB) $::env(REPORT_SDC)

# Name the unit of an instance by its first u_ level below the core
proc unit_of {name} {
  regsub -all {\\} $name {} name
  foreach part [split $name "./"] {
    if {[string match u_* $part] && $part ne "u_core"} {
      return $part
    }
  }
  return top
}

# Report the routing state and the slack at every corner of a routed block
proc report_signoff {} {
  # Count signal nets with two or more pins and no wire
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts "signoff_unrouted $unrouted"
  puts "signoff_routed [design_is_routed]"

  # Time the extracted parasitics with the routed clock tree at both corners
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
  foreach corner $::env(CORNERS) {
    foreach kind {max min} {
      set worst [sta::worst_slack -corner $corner -$kind]
      set total [sta::total_negative_slack -corner $corner -$kind]
      puts [format "signoff_slack %s %s %.1f %.1f" $corner $kind $worst $total]
    }
  }
}

# Report cells and the worst setup slack per unit before placement
proc report_units {} {
  # Exclude the reset port before placement, because its net is not buffered yet
  set_false_path -from [get_ports rst_n]

  # Count cells and area per unit, leaving out the stubbed units
  set stubs {}
  if {[info exists ::env(UNIT_STUBS)]} {
    set stubs $::env(UNIT_STUBS)
  }
  set part_patterns {}
  if {[info exists ::env(UNIT_PART_STUBS)]} {
    foreach part $::env(UNIT_PART_STUBS) {
      set levels [lmap level [split $part .] {format {%s(\[\d+\])?} $level}]
      lappend part_patterns [format {^(.*[./])?(%s)[./]} [join $levels {[./]}]]
    }
  }
  set block [ord::get_db_block]
  set micron [$block getDbUnitsPerMicron]
  set parts [dict create]
  set cells [dict create]
  set area [dict create]
  set macros [dict create]
  set macro_area [dict create]
  foreach inst [$block getInsts] {
    set unit [unit_of [$inst getName]]
    if {[lsearch -exact $stubs $unit] >= 0} {
      continue
    }

    # Count a stubbed part once per instance and leave its stub cells out
    set name [string map {\\ {}} [$inst getName]]
    set stubbed 0
    foreach pattern $part_patterns {
      if {[regexp $pattern $name -> prefix path]} {
        dict set parts $unit "$prefix$path" 1
        set stubbed 1
      }
    }
    if {$stubbed} {
      continue
    }

    set master [$inst getMaster]
    set size [expr {double([$master getWidth]) * [$master getHeight] / ($micron * $micron)}]
    foreach table {cells area macros macro_area} {
      if {![dict exists [set $table] $unit]} {
        dict set $table $unit 0
      }
    }
    if {[$master isBlock]} {
      dict incr macros $unit
      dict set macro_area $unit [expr {[dict get $macro_area $unit] + $size}]
    } else {
      dict incr cells $unit
      dict set area $unit [expr {[dict get $area $unit] + $size}]
    }
  }

  # Find the worst setup path per unit at the slow corner
  set worst [dict create]
  set paths [find_timing_paths -path_delay max -corner WC -group_path_count 5000000 \
    -endpoint_path_count 1]
  puts "unit_report: [llength $paths] endpoints timed at corner WC"
  foreach path $paths {
    set end [get_full_name [get_property $path endpoint]]
    set unit [unit_of $end]
    set slack [get_property $path slack]
    if {![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 0]} {
      set start [get_full_name [get_property $path startpoint]]
      dict set worst $unit [list $slack $start $end]
    }
  }

  # Print one row per unit, macros and stubbed parts apart from the standard cells
  foreach unit [lsort [dict keys $cells]] {
    set stubbed_parts 0
    if {[dict exists $parts $unit]} {
      set stubbed_parts [dict size [dict get $parts $unit]]
    }
    set size [format "cells %8d area %10.1f macros %3d macro_area %10.1f parts %2d" \
      [dict get $cells $unit] [dict get $area $unit] [dict get $macros $unit] \
      [dict get $macro_area $unit] $stubbed_parts]
    if {[dict exists $worst $unit]} {
      lassign [dict get $worst $unit] slack start end
      puts [format "unit_report %-20s %s slack %9.1f from %s to %s" $unit $size $slack $start \
        $end]
    } else {
      puts [format "unit_report %-20s %s slack none" $unit $size]
    }
  }
}

# Run the report the flow step asks for
if {$::env(REPORT_KIND) eq "signoff"} {
  report_signoff
} else {
  report_units
}
