../../rtl/bw_sync.sv
tb_bw_sync.sv
