common/macros/fakeram7_256x256.sv
common/macros/fakeram7_64x256.sv
common/macros/fakeregfile_128x64.sv
