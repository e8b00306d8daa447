../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_pkg.sv
../../rtl/sim_models/fakeram7_2048x39.sv
../../rtl/sim_models/fakeram7_256x32.sv
../../rtl/bw_ram_1p.sv
../../rtl/bw_fifo.sv
../../rtl/bw_reset_stage.sv
../../rtl/bw_secded64_enc.sv
../../rtl/bw_secded64_dec.sv
../../rtl/bw_secded32_enc.sv
../../rtl/bw_secded32_dec.sv
../../rtl/bw_buffer_mgr_arb.sv
../../rtl/bw_buffer_mgr_input.sv
../../rtl/bw_buffer_mgr_bank.sv
../../rtl/bw_buffer_mgr_free.sv
../../rtl/bw_buffer_mgr_release.sv
../../rtl/bw_buffer_mgr_chain.sv
../../rtl/bw_buffer_mgr.sv
../../rtl/sva/bw_fifo_sva.sv
../../rtl/sva/bw_buffer_mgr_sva.sv
../../rtl/sva/bw_buffer_mgr_chain_sva.sv
../../rtl/sva/bw_buffer_mgr_input_sva.sv
../../rtl/sva/bw_buffer_mgr_bank_sva.sv
tb_buffer_mgr.sv
