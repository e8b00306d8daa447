../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_pkg.sv
../../rtl/bw_reset_stage.sv
../../rtl/bw_rr_arb2.sv
../../rtl/bw_hit_router_pkg.sv
../../rtl/bw_hit_router_window.sv
../../rtl/bw_hit_router_heads.sv
../../rtl/bw_hit_router_skid.sv
../../rtl/bw_hit_router_target.sv
../../rtl/bw_hit_router_stages.sv
../../rtl/bw_hit_router.sv
../../rtl/sva/bw_hit_router_sva.sv
../../rtl/sva/bw_hit_router_skid_sva.sv
../../rtl/sva/bw_hit_router_heads_sva.sv
../../rtl/sva/bw_hit_router_target_sva.sv
../../rtl/sva/bw_hit_router_window_sva.sv
../../rtl/sva/bw_rr_arb2_sva.sv
router_model_pkg.sv
tb_router_addback.sv
