sva/bw_sva_pkg.sv
sva/bw_admission_sva.sv
sva/bw_apb_bridge_sva.sv
sva/bw_buffer_mgr_sva.sv
sva/bw_buffer_mgr_chain_sva.sv
sva/bw_buffer_mgr_input_sva.sv
sva/bw_buffer_mgr_bank_sva.sv
sva/bw_config_sva.sv
sva/bw_config_validate_sva.sv
sva/bw_fifo_sva.sv
sva/bw_formatter_sva.sv
sva/bw_formatter_emit_sva.sv
sva/bw_hit_router_sva.sv
sva/bw_hit_router_skid_sva.sv
sva/bw_hit_router_heads_sva.sv
sva/bw_hit_router_target_sva.sv
sva/bw_hit_router_window_sva.sv
sva/bw_watermark_sva.sv
sva/bw_link_rx_sva.sv
sva/bw_link_rx_fifo_sva.sv
sva/bw_monitor_sva.sv
sva/bw_monitor_links_sva.sv
sva/bw_page_assembly_sva.sv
sva/bw_timebase_sva.sv
sva/bw_ram_2p_sva.sv
sva/bw_rr_arb2_sva.sv
sva/bw_slice_table_sva.sv
sva/bw_slice_table_slots_sva.sv
sva/bw_slice_table_commit_sva.sv
sva/bw_uplink_sched_sva.sv
sva/bw_trigger_matcher_sva.sv
sva/bw_uplink_order_sva.sv
sva/bw_close_gate_sva.sv
