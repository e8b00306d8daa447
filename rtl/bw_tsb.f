bw_pkg.sv
bw_reg_pkg.sv
bw_sync.sv
bw_reset_sync.sv
bw_reset_stage.sv
bw_ram_1p.sv
bw_ram_2p.sv
bw_fifo.sv
bw_crc16.sv
bw_crc32.sv
bw_secded64_enc.sv
bw_secded64_dec.sv
bw_secded32_enc.sv
bw_secded32_dec.sv
bw_rr_arb2.sv
bw_timebase.sv
bw_link_rx_fifo.sv
bw_link_rx.sv
bw_hit_router_pkg.sv
bw_hit_router_window.sv
bw_hit_router_heads.sv
bw_hit_router_skid.sv
bw_hit_router_target.sv
bw_hit_router_stages.sv
bw_hit_router.sv
bw_watermark.sv
bw_page_assembly_wrq.sv
bw_page_assembly.sv
bw_buffer_mgr_arb.sv
bw_buffer_mgr_input.sv
bw_buffer_mgr_bank.sv
bw_buffer_mgr_free.sv
bw_buffer_mgr_release.sv
bw_buffer_mgr_chain.sv
bw_buffer_mgr.sv
bw_slice_table_pkg.sv
bw_slice_table_latency.sv
bw_admission.sv
bw_slice_table_events.sv
bw_slice_table_commit.sv
bw_slice_table_window.sv
bw_slice_table_slots.sv
bw_slice_table.sv
bw_trigger_matcher.sv
bw_formatter_pkg.sv
bw_formatter_pairs.sv
bw_formatter_walk.sv
bw_formatter_filter.sv
bw_formatter_emit.sv
bw_formatter.sv
bw_uplink_sched_slice.sv
bw_uplink_sched.sv
bw_apb_bridge.sv
bw_config_validate.sv
bw_config.sv
bw_monitor_links.sv
bw_monitor_stats.sv
bw_monitor.sv
bw_tsb_top.sv
