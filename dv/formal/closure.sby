[tasks]
kind
cover

[options]
cover: mode cover
cover: depth 16
kind: mode prove
kind: depth 12

[engines]
cover: smtbmc yices
kind: smtbmc bitwuzla

[script]
# Keep unpacked arrays as flops. Inferred memories get one write port per writer, and the
# priority logic between them swamps the solvers.
read_slang bw_pkg.sv bw_reset_stage.sv bw_slice_table_pkg.sv bw_slice_table_window.sv bw_watermark.sv bw_closure_formal.sv --top bw_closure_formal --no-implicit-memories
prep -top bw_closure_formal
flatten
opt -full

[files]
../../rtl/bw_pkg.sv
../../rtl/bw_reset_stage.sv
../../rtl/bw_slice_table_pkg.sv
../../rtl/bw_slice_table_window.sv
../../rtl/bw_watermark.sv
bw_closure_formal.sv
