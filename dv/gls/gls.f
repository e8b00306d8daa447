-F ../../rtl/bw_sim_models.f
../../rtl/bw_pkg.sv
../../rtl/bw_reg_pkg.sv
../../rtl/sva/bw_sva_pkg.sv
-F ../tb/bw_tb.f
tb_gls_stream.sv
tb_gls_reset.sv
