// Simulation models of the PDK macros
sim/fakeram7_128x64.sv
sim/fakeram7_2048x39.sv
sim/fakeram7_256x256.sv
sim/fakeram7_64x256.sv
