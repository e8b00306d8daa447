../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_pkg.sv
../../rtl/bw_reset_stage.sv
../../rtl/bw_fifo.sv
../../rtl/bw_crc32.sv
../../rtl/bw_formatter_pkg.sv
../../rtl/bw_formatter_pairs.sv
../../rtl/bw_formatter_walk.sv
../../rtl/bw_formatter_filter.sv
../../rtl/bw_formatter_emit.sv
../../rtl/bw_formatter.sv
../../rtl/bw_uplink_sched_slice.sv
../../rtl/bw_uplink_sched.sv
../../rtl/sva/bw_formatter_sva.sv
../../rtl/sva/bw_formatter_emit_sva.sv
../../rtl/sva/bw_uplink_sched_sva.sv
+incdir+.
formatter_model_pkg.sv
tb_formatter.sv
