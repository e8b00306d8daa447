+incdir+.
../../rtl/bw_pkg.sv
../../rtl/bw_reset_stage.sv
../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_timebase.sv
../../rtl/bw_slice_table_pkg.sv
../../rtl/bw_slice_table_latency.sv
../../rtl/bw_slice_table_events.sv
../../rtl/bw_slice_table_commit.sv
../../rtl/bw_slice_table_window.sv
../../rtl/bw_slice_table_slots.sv
../../rtl/bw_slice_table.sv
../../rtl/bw_trigger_matcher.sv
../../rtl/sva/bw_slice_table_sva.sv
../../rtl/sva/bw_slice_table_slots_sva.sv
../../rtl/sva/bw_slice_table_commit_sva.sv
../../rtl/sva/bw_trigger_matcher_sva.sv
bw_reset_stage_model.sv
tb_trigger_matcher.sv
