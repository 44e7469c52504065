# Stub units outside the group

# Replace each unit named in UNIT_STUBS by a stub that registers a fold of its inputs into each
# output. A blackbox would be refused by OpenROAD without a LEF view, and a stub without inputs
# or outputs would let synthesis remove the logic that drives it or reads it. The slang front
# end names a module after its instance path and flattens interface ports into plain ports.
proc write_stub {module file} {
  yosys select =$module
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

set listed [tee -q -s result.string select -list-mod "*.u_core.*"]
foreach unit $::env(UNIT_STUBS) {
  foreach module [split $listed "\n"] {
    if {[regexp "\\.u_core\\.(g_\\w+\\.)?$unit\$" $module]} {
      puts "unit_stub: $module"
      set file $::env(OBJECTS_DIR)/stub_$unit.v
      blackbox =$module
      write_stub $module $file
      delete =$module
      read_verilog -sv $file
    }
  }
}
hierarchy -top $::env(DESIGN_NAME)
