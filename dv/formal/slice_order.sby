[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 12

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
# Keep unpacked arrays as flops. Inferred memories get one write port per writer, and the
# priority logic between them swamps the solvers.
read_slang bw_pkg.sv bw_reset_stage.sv bw_slice_table_pkg.sv bw_slice_table_slots.sv bw_uplink_sched_slice.sv bw_uplink_sched.sv bw_slice_order_formal.sv --top bw_slice_order_formal --no-implicit-memories
prep -top bw_slice_order_formal
flatten
opt -full

[files]
../../rtl/bw_pkg.sv
../../rtl/bw_reset_stage.sv
../../rtl/bw_slice_table_pkg.sv
../../rtl/bw_slice_table_slots.sv
../../rtl/bw_uplink_sched_slice.sv
../../rtl/bw_uplink_sched.sv
bw_slice_order_formal.sv
