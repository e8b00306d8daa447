../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_pkg.sv
../../rtl/bw_rr_arb2.sv
../../rtl/sva/bw_rr_arb2_sva.sv
+incdir+.
bw_rr_arb2_exerciser.sv
bw_shape_verdict.sv
tb_bw_rr_arb2.sv
