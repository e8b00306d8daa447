+incdir+.
../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_pkg.sv
../../rtl/bw_reset_stage.sv
../../rtl/bw_page_assembly_wrq.sv
../../rtl/bw_page_assembly.sv
../../rtl/sva/bw_page_assembly_sva.sv
tb_page_assembly.sv
