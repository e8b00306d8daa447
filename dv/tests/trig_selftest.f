../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_pkg.sv
+incdir+../tb
../tb/bw_tb_if.sv
../tb/bw_tb_pkg.sv
tb_trig_selftest.sv
