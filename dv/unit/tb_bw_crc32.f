../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_crc32.sv
tb_bw_crc32.sv
