rtl/macros/sim/fakeregfile_128x64.sv
rtl/macros/sim/fakeregfile_32x46.sv
