# Elaborated unit netlist

yosys -import

# Read the macros as cells, as the flow does, and elaborate the build with its hierarchy kept
foreach macro $::env(MACROS) {
  yosys read_liberty -lib $::env(PLATFORM_DIR)/lib/NLDM/$macro.lib
}
set blackboxes {}
foreach macro $::env(MACROS) {
  lappend blackboxes --blackboxed-module $macro
}
yosys read_slang --keep-hierarchy -D SYNTHESIS --compat=vcs --ignore-assertions \
  --top $::env(BUILD) {*}$::env(SOURCES) {*}$blackboxes

# Keep the unit and the modules below it, under the name that synthesis gives the unit
set modules [tee -q -s result.string select -list-mod "*.u_core.$::env(UNIT)"]
set module [lindex [split [string trim $modules] "\n"] 0]
if {$module eq ""} {
  puts "elab_unit: no module for $::env(UNIT)"
  exit 1
}
puts "elab_unit: $module"
yosys hierarchy -top $module

# Lower the processes and the cells that the netlist writer cannot print
yosys proc
yosys opt_clean
yosys bwmuxmap
yosys demuxmap
yosys opt_clean
yosys write_verilog -noattr $::env(OUTPUT)
