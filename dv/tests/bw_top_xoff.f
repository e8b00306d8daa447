+incdir+.
-F bw_top.f
tb_top_xoff_mid_record.sv
