+incdir+.
-F bw_top.f
tb_top_commit_refusals.sv
