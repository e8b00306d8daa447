../../rtl/sva/bw_sva_pkg.sv
../../rtl/sim_models/fakeram7_2048x39.sv
../../rtl/sim_models/fakeram7_256x32.sv
../../rtl/bw_ram_1p.sv
bw_ram_1p_exerciser.sv
bw_shape_verdict.sv
tb_bw_ram_1p.sv
