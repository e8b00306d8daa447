../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_secded64_enc.sv
../../rtl/bw_secded64_dec.sv
../../rtl/bw_secded32_enc.sv
../../rtl/bw_secded32_dec.sv
tb_bw_secded.sv
