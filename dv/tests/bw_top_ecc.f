+incdir+.
-F bw_top.f
../tb/bw_ram_probe_pkg.sv
../tb/bw_adm_ram_probe.sv
../tb/bw_chain_ram_probe.sv
tb_top_ecc.sv
tb_top_trig_ecc.sv
