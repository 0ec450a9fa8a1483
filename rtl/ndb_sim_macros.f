sim/fakeram7_128x64.sv
sim/fakeram7_2048x39.sv
sim/fakeram7_256x256.sv
sim/fakeram7_256x32.sv
sim/fakeram7_256x34.sv
sim/fakeram7_64x21.sv
sim/fakeram7_64x25.sv
sim/fakeram7_64x256.sv
sim/fakeram7_64x28.sv
sim/fakeregfile_128x64.sv
sim/fakeregfile_32x46.sv
sim/fakeregfile_64x64.sv
