[tasks]
kind
cover

[options]
kind: mode prove
kind: depth 1
cover: mode cover
cover: depth 16

[engines]
kind: smtbmc bitwuzla
cover: smtbmc yices

[script]
# Keep unpacked arrays as flops. Inferred memories get one write port per writer, and the
# priority logic between them swamps the solvers.
read_slang bw_pkg.sv bw_secded32_enc.sv bw_buffer_mgr_free.sv bw_free_list_formal.sv --top bw_free_list_formal --no-implicit-memories
prep -top bw_free_list_formal
flatten
opt -full

[files]
../../rtl/bw_pkg.sv
../../rtl/bw_secded32_enc.sv
../../rtl/bw_buffer_mgr_free.sv
bw_free_list_formal.sv
