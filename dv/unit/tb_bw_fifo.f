../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_fifo.sv
../../rtl/sva/bw_fifo_sva.sv
+incdir+.
bw_fifo_exerciser.sv
bw_shape_verdict.sv
tb_bw_fifo.sv
