../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_reset_sync.sv
tb_bw_reset_sync.sv
