../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_pkg.sv
../../rtl/bw_reset_stage.sv
../../rtl/bw_crc16.sv
../../rtl/sim_models/fakeregfile_128x64.sv
../../rtl/bw_ram_2p.sv
../../rtl/bw_link_rx_fifo.sv
../../rtl/bw_link_rx.sv
../../rtl/sva/bw_link_rx_sva.sv
../../rtl/sva/bw_link_rx_fifo_sva.sv
../../rtl/sva/bw_ram_2p_sva.sv
tb_link_rx.sv
