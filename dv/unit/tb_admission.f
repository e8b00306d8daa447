../../rtl/bw_pkg.sv
../../rtl/bw_reset_stage.sv
../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_admission.sv
../../rtl/sva/bw_admission_sva.sv
bw_reset_stage_model.sv
+incdir+.
tb_admission.sv
