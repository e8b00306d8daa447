../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_sync.sv
tb_bw_sync.sv
