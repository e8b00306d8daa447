../../rtl/sva/bw_sva_pkg.sv
../../rtl/bw_pkg.sv
../../rtl/bw_reset_stage.sv
../../rtl/bw_reg_pkg.sv
../../rtl/bw_sync.sv
../../rtl/bw_reset_sync.sv
../../rtl/bw_apb_bridge.sv
../../rtl/bw_config_validate.sv
../../rtl/bw_config.sv
../../rtl/bw_monitor_links.sv
../../rtl/bw_monitor_stats.sv
../../rtl/bw_monitor.sv
../../rtl/sva/bw_apb_bridge_sva.sv
../../rtl/sva/bw_config_sva.sv
../../rtl/sva/bw_config_validate_sva.sv
../../rtl/sva/bw_monitor_sva.sv
../../rtl/sva/bw_monitor_links_sva.sv
config_model_pkg.sv
config_apb_if.sv
config_apb_pkg.sv
tb_config.sv
