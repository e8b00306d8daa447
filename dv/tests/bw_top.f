-F ../../rtl/bw_sim_models.f
-F ../../rtl/bw_tsb.f
-F ../../rtl/bw_tsb_sva.f
-F ../tb/bw_tb.f
tb_top_smoke.sv
tb_top_stream.sv
tb_top_xoff.sv
tb_top_errors.sv
tb_top_window.sv
bw_full_load_test.sv
tb_top_core_reset.sv
tb_top_apb_reset.sv
tb_top_random_init.sv
tb_top_refusals.sv
tb_top_reconfig.sv
tb_top_truncate.sv
tb_top_epochs.sv
tb_top_commit_race.sv
tb_top_registers.sv
tb_top_deepen_commit.sv
tb_top_stop_latency.sv
tb_top_wm_wrap.sv
tb_top_wm_epochs.sv
tb_top_wm_dr2.sv
tb_top_dead_start.sv
tb_top_dead_midrun.sv
tb_top_dr8.sv
bw_adm_test.sv
tb_top_admission.sv
tb_top_irq.sv
tb_top_trig_windows.sv
tb_top_trig_overflow.sv
tb_top_trig_straddle.sv
tb_top_trig_refusals.sv
tb_top_trig_switch.sv
tb_top_trig_throughput.sv
tb_top_reconfig_modes.sv
tb_top_trig_dead.sv
tb_top_trig_queue_edges.sv
tb_top_trig_rate.sv
tb_top_trig_overload.sv
tb_top_trig_page_cut.sv
tb_top_trig_hold_bound.sv
tb_top_replay.sv
tb_top_readmit.sv
tb_top_ct_events.sv
tb_top_ct_stop.sv
tb_top_hold_release_burst.sv
tb_top_addback_all_dead.sv
tb_top_adm_late_blocks.sv
tb_top_dead_resend.sv
tb_top_dead_time_ahead.sv
tb_top_dead_time_jump.sv
tb_top_dead_last_frame.sv
tb_top_dead_bad_header.sv
tb_top_dead_trig_armed.sv
tb_top_hold_unmasked.sv
tb_top_removed_all_dead.sv
tb_top_addback_waiting.sv
tb_top_removed_dead_gap.sv
tb_top_restart_ids.sv
tb_top_trig_restart.sv
tb_top_trig_dead_added.sv
tb_top_trig_epoch_read.sv
tb_top_hold_ahead.sv
tb_top_hold_power_cycle.sv
tb_top_hold_backlog.sv
tb_top_hold_long_silence.sv
tb_top_hold_partial_silence.sv
tb_top_hold_addback.sv
tb_top_hold_jump_commit.sv
tb_top_hold_catchup.sv
tb_top_hold_dead_resume_xoff.sv
tb_top_hold_dead_catchup.sv
tb_top_truncate_catchup.sv
tb_top_run_cycles.sv
tb_top_dispatch_stress.sv
tb_top_page_bursts.sv
tb_top_trig_dispatch.sv
