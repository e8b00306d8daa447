../../rtl/sva/bw_sva_pkg.sv
../../rtl/sim_models/fakeregfile_128x64.sv
../../rtl/bw_ram_2p.sv
../../rtl/sva/bw_ram_2p_sva.sv
bw_ram_2p_exerciser.sv
bw_shape_verdict.sv
tb_bw_ram_2p.sv
