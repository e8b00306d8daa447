../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_pkg.sv
../../rtl/bw_reset_stage.sv
../../rtl/bw_reg_pkg.sv
tb_config_header.sv
