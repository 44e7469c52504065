rtl/ram/sim/fakeram7_128x64.sv
rtl/ram/sim/fakeram7_2048x39.sv
rtl/ram/sim/fakeram7_256x256.sv
rtl/ram/sim/fakeram7_256x32.sv
rtl/ram/sim/fakeram7_256x34.sv
rtl/ram/sim/fakeram7_64x21.sv
rtl/ram/sim/fakeram7_64x25.sv
rtl/ram/sim/fakeram7_64x256.sv
rtl/ram/sim/fakeram7_64x28.sv
rtl/ram/sim/fakeregfile_128x64.sv
rtl/ram/sim/fakeregfile_32x46.sv
rtl/ram/sim/fakeregfile_64x64.sv
