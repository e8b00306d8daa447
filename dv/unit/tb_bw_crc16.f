../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_crc16.sv
tb_bw_crc16.sv
