../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_pkg.sv
../../rtl/bw_reset_stage.sv
../../rtl/bw_crc16.sv
../../rtl/bw_link_rx_fifo.sv
../../rtl/bw_link_rx.sv
../../rtl/sva/bw_link_rx_sva.sv
tb_link_rx.sv
