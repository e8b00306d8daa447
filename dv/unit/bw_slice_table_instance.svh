// Slice table instance of the unit testbenches

// Early dispatch ports. A testbench that does not drive them leaves them idle.
logic [1:0] pa_st_page_valid = '0;
slot_t [1:0] pa_st_page_slot = '0;
logic bm_chain_final_valid = 1'b0;
chain_final_t bm_chain_final = '0;
logic wm_st_forecast_valid = 1'b0;
slice_id_t wm_st_forecast_id = '0;
forecast_t wm_st_forecast = '0;
logic st_wm_cand_valid;
wm_candidate_t st_wm_cand;
logic st_fmt_done_valid;
slice_done_t st_fmt_done;

// Last beats on the uplinks. Unless the testbench drives its own, each comes with its lane's
// completion.
logic last_beat_own = 1'b0;
logic [NumUplinks-1:0] last_beat = '0;
logic [NumUplinks-1:0] us_st_last_beat;

assign us_st_last_beat = last_beat_own ? last_beat : fmt_st_done_valid;

// Lane that takes a record, as the scheduler's lane pick names it in the cycle of the handshake.
// The testbench offers one idle lane with each ready.
logic [NumUplinks-1:0] lane_offer = '0;
logic [NumUplinks-1:0] us_st_start_lane;

assign us_st_start_lane = (st_us_rec_valid && us_st_rec_ready) ? lane_offer : '0;

// Offer a random idle lane, or none while every lane is busy
function automatic logic [NumUplinks-1:0] idle_lane_offer();
  int unsigned lane;
  if (lane_busy == '1) return '0;
  do lane = $urandom_range(0, NumUplinks - 1); while (lane_busy[lane]);
  return NumUplinks'(1) << lane;
endfunction

// The lane named with the handshake must be the one idle lane offered
function automatic int unsigned taken_lane();
  checks++;
  if (!$onehot(us_st_start_lane) || (us_st_start_lane & lane_busy) != '0) begin
    fail($sformatf("record taken by lanes %b with lanes %b busy", us_st_start_lane, lane_busy));
  end
  for (int lane = 0; lane < NumUplinks; lane++) begin
    if (us_st_start_lane[lane]) return lane;
  end
  return 0;
endfunction

bw_slice_table u_table (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_st_start(cfg_st_start),
    .cfg_st_run(cfg_st_run),
    .cfg_st_set(cfg_st_set),
    .cfg_st_stop(cfg_st_stop),
    .cfg_st_arm_valid(cfg_st_arm_valid),
    .cfg_st_arm(cfg_st_arm),
    .st_cfg_arm_done(st_cfg_arm_done),
    .st_cfg_arm_accepted(st_cfg_arm_accepted),
    .st_cfg_arm_reason(st_cfg_arm_reason),
    .st_cfg_status(st_cfg_status),
    .tbase_st_local_time(tbase_st_local_time),
    .st_rtr_open_valid(st_rtr_open_valid),
    .rtr_st_open_ready(rtr_st_open_ready),
    .st_rtr_open(st_rtr_open),
    .st_rtr_close_valid(st_rtr_close_valid),
    .rtr_st_close_ready(rtr_st_close_ready),
    .st_rtr_close_slot(st_rtr_close_slot),
    .st_rtr_next_mask(st_rtr_next_mask),
    .st_rtr_started(st_rtr_started),
    .st_rtr_running(st_rtr_running),
    .st_rtr_run_start_time(st_rtr_run_start_time),
    .st_rtr_window_tag(st_rtr_window_tag),
    .rtr_st_beyond(rtr_st_beyond),
    .rtr_st_far(rtr_st_far),
    .rtr_st_depth_hold(rtr_st_depth_hold),
    .rtr_st_beyond_tag(rtr_st_beyond_tag),
    .st_wm_run_start(st_wm_run_start),
    .st_wm_running(st_wm_running),
    .st_wm_oldest_valid(st_wm_oldest_valid),
    .st_wm_oldest(st_wm_oldest),
    .wm_st_close_valid(wm_st_close_valid),
    .wm_st_close_id(wm_st_close_id),
    .wm_st_dead_mask(wm_st_dead_mask),
    .st_wm_cand_valid(st_wm_cand_valid),
    .st_wm_cand(st_wm_cand),
    .wm_st_forecast_valid(wm_st_forecast_valid),
    .wm_st_forecast_id(wm_st_forecast_id),
    .wm_st_forecast(wm_st_forecast),
    .pa_st_chain_valid(pa_st_chain_valid),
    .pa_st_chain_slot(pa_st_chain_slot),
    .pa_st_chain_link(pa_st_chain_link),
    .pa_st_trunc_valid(pa_st_trunc_valid),
    .pa_st_trunc_slot(pa_st_trunc_slot),
    .pa_st_page_valid(pa_st_page_valid),
    .pa_st_page_slot(pa_st_page_slot),
    .bm_chain_final_valid(bm_chain_final_valid),
    .bm_chain_final(bm_chain_final),
    .adm_st_overload(adm_st_overload),
    .adm_st_force(adm_st_force),
    .st_adm_active(st_adm_active),
    .st_adm_set(st_adm_set),
    .st_adm_free_slots(st_adm_free_slots),
    .st_adm_drainable(st_adm_drainable),
    .st_adm_truncated(st_adm_truncated),
    .st_adm_forced(st_adm_forced),
    .st_adm_drop_ahead(),
    .st_rtr_armed_mask(st_rtr_armed_mask),
    .st_rtr_drop_waiting(st_rtr_drop_waiting),
    .rtr_st_drop_busy(rtr_st_drop_busy),
    .rtr_st_drop_valid(rtr_st_drop_valid),
    .rtr_st_drop_time(rtr_st_drop_time),
    .bm_st_flush_valid(bm_st_flush_valid),
    .bm_st_flush_slot(bm_st_flush_slot),
    .st_bm_rel_valid(st_bm_rel_valid),
    .st_bm_rel(st_bm_rel),
    .bm_st_rel_ready(bm_st_rel_ready),
    .bm_st_rel_done_valid(bm_st_rel_done_valid),
    .bm_st_rel_done_slot(bm_st_rel_done_slot),
    .st_us_rec_valid(st_us_rec_valid),
    .st_us_rec(st_us_rec),
    .us_st_rec_ready(us_st_rec_ready),
    .us_st_start_lane(us_st_start_lane),
    .fmt_st_done_valid(fmt_st_done_valid),
    .fmt_st_done(fmt_st_done),
    .us_st_last_beat(us_st_last_beat),
    .st_fmt_done_valid(st_fmt_done_valid),
    .st_fmt_done(st_fmt_done),
    .st_trig_start(st_trig_start),
    .st_trig_running(st_trig_running),
    .st_trig_keep_id(st_trig_keep_id),
    .trig_st_look_id(trig_st_look_id),
    .st_trig_look(st_trig_look),
    .trig_st_ev_valid(trig_st_ev_valid),
    .trig_st_ev(trig_st_ev),
    .st_trig_ev_ready(st_trig_ev_ready),
    .trig_st_floor(trig_st_floor),
    .st_cfg_trig_busy(st_cfg_trig_busy),
    .fmt_st_view_slot(fmt_st_view_slot),
    .st_fmt_view(st_fmt_view),
    .st_mon_latency_valid(st_mon_latency_valid),
    .st_mon_latency_ticks(st_mon_latency_ticks)
);
