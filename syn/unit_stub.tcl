# Stub units outside the group

# Replace each unit named in UNIT_STUBS by a stub that registers a fold of its inputs into each
# output. A blackbox would be refused by OpenROAD without a LEF view, and a stub without inputs
# or outputs would let synthesis remove the logic that drives it or reads it. The slang front
# end names a module after its instance path and flattens interface ports into plain ports.
proc write_stub {module file} {
  yosys select =[string map {[ ? ] ?} $module]
  yosys write_verilog -blackboxes -selected $file.ports
  yosys select -clear
  set inputs {}
  set outputs {}
  set channel [open $file.ports r]
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^\s*(input|output)\s+(\[(\d+):(\d+)\]\s+)?(\S+)\s*;} $line -> direction range high low name]} {
      set width [expr {$range eq "" ? 1 : abs($high - $low) + 1}]
      if {$direction eq "input" && $name ne "clk"} {
        lappend inputs [list $name $width]
      } elseif {$direction eq "output"} {
        lappend outputs [list $name $width]
      }
    }
  }
  close $channel

  set input_width 0
  set ports {clk}
  set declarations {"  input clk;"}
  foreach port $inputs {
    lassign $port name width
    lappend ports "$name "
    lappend declarations "  input \[[expr {$width - 1}]:0\] $name ;"
    incr input_width $width
  }
  set output_width 0
  foreach port $outputs {
    lassign $port name width
    lappend ports "$name "
    lappend declarations "  output \[[expr {$width - 1}]:0\] $name ;"
    incr output_width $width
  }
  set in_names [lmap port [lreverse $inputs] {format "%s " [lindex $port 0]}]
  set out_names [lmap port [lreverse $outputs] {format "%s " [lindex $port 0]}]

  set channel [open $file w]
  puts $channel "module \\$module ([join $ports {, }]);"
  puts $channel [join $declarations "\n"]
  puts $channel "  wire \[[expr {max($input_width, 1) - 1}]:0\] in_bits;"
  puts $channel "  reg \[[expr {max($output_width, 1) - 1}]:0\] out_bits;"
  puts $channel "  reg fold;"
  puts $channel "  integer i, j;"
  if {$input_width > 0} {
    puts $channel "  assign in_bits = {[join $in_names {, }]};"
  } else {
    puts $channel "  assign in_bits = 1'b0;"
  }
  puts $channel "  always @(posedge clk)"
  puts $channel "    for (i = 0; i < $output_width; i = i + 1) begin"
  puts $channel "      fold = 1'b0;"
  puts $channel "      for (j = i % [expr {max($input_width, 1)}]; j < [expr {max($input_width, 1)}]; j = j + $output_width)"
  puts $channel "        fold = fold ^ in_bits\[j\];"
  puts $channel "      out_bits\[i\] <= fold;"
  puts $channel "    end"
  if {$output_width > 0} {
    puts $channel "  assign {[join $out_names {, }]} = out_bits;"
  }
  puts $channel "endmodule"
  close $channel
}

# Replace one module by its stub. Brackets become single-character wildcards, because Yosys
# reads them in a name as a character class.
proc stub_module {module file} {
  set name [string map {[ ? ] ?} $module]
  puts "unit_stub: $module"
  blackbox =$name
  write_stub $module $file
  delete =$name
  read_verilog -sv $file
}

set listed [tee -q -s result.string select -list-mod "*.u_core.*"]
set units {}
if {[info exists ::env(UNIT_STUBS)]} {
  set units $::env(UNIT_STUBS)
}
foreach unit $units {
  foreach module [split $listed "\n"] {
    if {[regexp "\\.u_core\\.(g_\\w+\\.)?$unit\$" $module]} {
      stub_module $module $::env(OBJECTS_DIR)/stub_$unit.v
    }
  }
}

# Replace each module below a kept unit whose path ends in a name of UNIT_PART_STUBS (for
# example g_engine.u_engine), with any index on each level of that name
set parts {}
if {[info exists ::env(UNIT_PART_STUBS)]} {
  set parts $::env(UNIT_PART_STUBS)
}
set count 0
foreach part $parts {
  set pattern [join [lmap level [split $part .] {format {%s(\[\d+\])?} $level}] {\.}]
  foreach module [split $listed "\n"] {
    if {[regexp "\\.u_core\\.(g_\\w+\\.)?(u_\\w+)\\.(.*\\.)?$pattern\$" $module -> - unit]
        && [lsearch -exact $units $unit] < 0} {
      stub_module $module $::env(OBJECTS_DIR)/stub_${unit}_part$count.v

      # Keep the stub a module of its own, below the keep size, so that a gate-level run can
      # put the RTL part back in its place
      setattr -mod -set keep_hierarchy 1 =[string map {[ ? ] ?} $module]
      incr count
    }
  }
}

# Replace each sub-unit of a layout piece that another piece holds, named by its instance path
# below the piece's top (PIECE_STUBS, for example u_format.u_frame). The stub stays a module of
# its own, so that a gate-level run can put the RTL sub-unit back in its place.
if {[info exists ::env(PIECE_STUBS)]} {
  set modules [split [tee -q -s result.string select -list-mod "*"] "\n"]
  foreach path $::env(PIECE_STUBS) {
    set suffix "\$$::env(DESIGN_NAME).$path"
    set found 0
    foreach module $modules {
      if {[string equal [string range $module end-[expr {[string length $suffix] - 1}] end] \
          $suffix]} {
        stub_module $module $::env(OBJECTS_DIR)/stub_[string map {. _} $path].v
        setattr -mod -set keep_hierarchy 1 =[string map {[ ? ] ?} $module]
        incr found
      }
    }
    if {$found != 1} {
      error "unit_stub: $found modules at $path below $::env(DESIGN_NAME), expected one"
    }
  }
}

hierarchy -top $::env(DESIGN_NAME)
