+incdir+.
bw_tb_if.sv
bw_tb_pkg.sv
bw_cover_pkg.sv
bw_tb_cover.sv
bw_tb_harness.sv
