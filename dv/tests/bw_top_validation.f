+incdir+.
-F bw_top.f
tb_top_validation_limits.sv
