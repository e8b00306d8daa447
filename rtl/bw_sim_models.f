sim_models/fakeram7_2048x39.sv
sim_models/fakeram7_256x32.sv
sim_models/fakeregfile_128x64.sv
