../../rtl/bw_pkg.sv
../../rtl/bw_reset_stage.sv
../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_watermark.sv
../../rtl/sva/bw_watermark_sva.sv
+incdir+.
tb_watermark.sv
