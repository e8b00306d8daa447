+incdir+.
-F bw_top.f
tb_top_core_reset_edges.sv
tb_top_apb_reset_edges.sv
tb_top_core_reset_triggers.sv
