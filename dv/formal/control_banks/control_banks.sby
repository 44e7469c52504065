[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top crz_control_banks_formal crz_pkg.sv crz_ram_sp.sv fakeram7_256x32.sv crz_control_unpack.sv crz_control_zones.sv crz_control_banks_formal.sv
prep -top crz_control_banks_formal

[files]
../../../rtl/pkg/crz_pkg.sv
../../../rtl/ram/crz_ram_sp.sv
../../../rtl/ram/sim/fakeram7_256x32.sv
../../../rtl/control/crz_control_unpack.sv
../../../rtl/control/crz_control_zones.sv
crz_control_banks_formal.sv
