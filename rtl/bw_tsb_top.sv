// Birdwing-TSB top level

module bw_tsb_top
  import bw_pkg::*;
(
    // Core clock and reset
    input logic clk,
    input logic rst_n,

    // APB clock and reset
    input logic pclk,
    input logic presetn,

    // Front-end link PHYs
    input logic [NumLinks-1:0] phy_rx_valid,
    input logic [NumLinks-1:0][31:0] phy_rx_data,
    input logic [NumLinks-1:0] phy_rx_ctrl,
    output logic [NumLinks-1:0] fe_hold,

    // Timing system stream
    input logic tim_valid,
    input logic tim_kind,
    input logic [TimestampW-1:0] tim_timestamp,

    // AXI4-Stream uplinks
    output logic [NumUplinks-1:0][BeatW-1:0] up_tdata,
    output logic [NumUplinks-1:0] up_tvalid,
    output logic [NumUplinks-1:0] up_tlast,
    input logic [NumUplinks-1:0] up_tready,
    input logic [NumUplinks-1:0] up_xoff,

    // APB4 register port
    input logic [11:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    // Interrupt, pclk domain
    output logic irq
);

  // Reset synchronizers
  logic core_rst_n;
  logic apb_rst_n;

  // Local time
  tick_time_t tbase_local_time;
  logic tbase_tick;
  logic tbase_trig_valid;
  tick_time_t tbase_trig_time;
  logic tbase_trig_negative;

  // Trigger matcher
  logic st_trig_start;
  logic st_trig_running;
  slice_id_t st_trig_keep_id;
  slice_id_t trig_st_look_id;
  trig_look_t st_trig_look;
  logic trig_st_ev_valid;
  rec_t trig_st_ev;
  logic st_trig_ev_ready;
  tick_time_t trig_st_floor;
  trig_events_t trig_mon_events;
  logic st_cfg_trig_busy;
  slot_t [NumUplinks-1:0] fmt_st_view_slot;
  slot_view_t [NumUplinks-1:0] st_fmt_view;

  // Receivers
  logic [NumLinks-1:0] rx_rtr_valid;
  logic [NumLinks-1:0] rtr_rx_ready;
  rx_item_t [NumLinks-1:0] rx_rtr_item;
  logic [NumLinks-1:0] rx_rtr_overflow;
  logic [NumLinks-1:0] rx_wm_activity;
  logic [NumLinks-1:0] rx_wm_capture;
  age_t [NumLinks-1:0] rx_wm_age;
  rx_events_t [NumLinks-1:0] rx_mon_events;
  rx_counters_t [NumLinks-1:0] rx_mon_counters;
  logic [NumLinks-1:0][$clog2(RxFifoDepth + 1)-1:0] rx_adm_level;

  // Router
  logic st_rtr_open_valid;
  logic rtr_st_open_ready;
  win_open_t st_rtr_open;
  logic st_rtr_close_valid;
  logic rtr_st_close_ready;
  slot_t st_rtr_close_slot;
  link_mask_t st_rtr_next_mask;
  logic st_rtr_started;
  logic st_rtr_running;
  tick_time_t st_rtr_run_start_time;
  window_tag_t st_rtr_window_tag;
  logic rtr_st_beyond;
  logic rtr_st_far;
  window_tag_t rtr_st_beyond_tag;
  logic [1:0] rtr_pa_valid;
  rtr_item_t [1:0] rtr_pa_item;
  logic pa_rtr_ready;
  logic [1:0] rtr_wm_valid;
  link_time_t [1:0] rtr_wm_time;
  link_mask_t rtr_wm_pending;
  logic [1:0] rtr_mon_valid;
  hit_event_t [1:0] rtr_mon_event;

  // Page assembly
  logic [1:0] bm_pa_page_valid;
  page_t [1:0] bm_pa_page;
  logic [1:0] pa_bm_page_take;
  logic pa_bm_wr_valid;
  wr_req_t pa_bm_wr;
  logic bm_pa_wr_ready;
  logic pa_st_chain_valid;
  slot_t pa_st_chain_slot;
  link_t pa_st_chain_link;
  logic pa_st_trunc_valid;
  slot_t pa_st_trunc_slot;
  logic [1:0] pa_st_page_valid;
  slot_t [1:0] pa_st_page_slot;
  logic [1:0] pa_mon_valid;
  hit_event_t [1:0] pa_mon_event;

  // Buffer manager
  logic bm_st_flush_valid;
  slot_t bm_st_flush_slot;
  logic st_bm_rel_valid;
  release_req_t st_bm_rel;
  logic bm_st_rel_ready;
  logic bm_st_rel_done_valid;
  slot_t bm_st_rel_done_slot;
  logic bm_chain_final_valid;
  chain_final_t bm_chain_final;
  logic [NumUplinks-1:0] fmt_bm_req_valid;
  rd_req_t [NumUplinks-1:0] fmt_bm_req;
  logic [NumUplinks-1:0] bm_fmt_req_ready;
  logic [NumUplinks-1:0] bm_fmt_rsp_valid;
  rd_rsp_t [NumUplinks-1:0] bm_fmt_rsp;
  occupancy_t bm_occupancy;
  ecc_event_t bm_mon_ecc;

  // Slice table
  logic cfg_st_start;
  run_start_t cfg_st_run;
  cfg_set_t cfg_st_set;
  logic cfg_st_stop;
  logic cfg_bm_restart;
  logic cfg_st_arm_valid;
  arm_req_t cfg_st_arm;
  logic st_cfg_arm_done;
  logic st_cfg_arm_accepted;
  reason_e st_cfg_arm_reason;
  st_status_t st_cfg_status;
  logic st_us_rec_valid;
  rec_t st_us_rec;
  logic us_st_rec_ready;
  logic st_mon_latency_valid;
  logic [31:0] st_mon_latency_ticks;
  logic st_fmt_done_valid;
  slice_done_t st_fmt_done;
  logic [NumUplinks-1:0] us_st_last_beat;

  // Formatter lanes and scheduler
  logic [NumUplinks-1:0] us_fmt_start_valid;
  rec_t us_fmt_rec;
  logic [NumUplinks-1:0] fmt_us_idle;
  logic [NumUplinks-1:0] fmt_us_tvalid;
  logic [NumUplinks-1:0][BeatW-1:0] fmt_us_tdata;
  logic [NumUplinks-1:0] fmt_us_tlast;
  logic [NumUplinks-1:0] us_fmt_tready;
  logic [NumUplinks-1:0] fmt_st_done_valid;
  lane_done_t [NumUplinks-1:0] fmt_st_done;
  logic [NumUplinks-1:0] fmt_mon_trunc_valid;
  trunc_count_t [NumUplinks-1:0] fmt_mon_trunc;

  // Configuration and monitor
  logic apb_cfg_req_valid;
  reg_req_t apb_cfg_req;
  logic cfg_apb_rsp_valid;
  reg_rsp_t cfg_apb_rsp;
  logic cfg_tbase_load;
  tick_time_t cfg_tbase_time;
  logic [31:0] cfg_wm_link_timeout;
  logic [31:0] cfg_trig_latency;
  logic cfg_mon_req_valid;
  reg_req_t cfg_mon_req;
  logic mon_cfg_rsp_valid;
  reg_rsp_t mon_cfg_rsp;
  logic [3:0] cfg_mon_irq_events;
  logic mon_irq;

  // Admission control
  logic adm_st_overload;
  logic adm_st_force;
  logic st_adm_active;
  cfg_set_t st_adm_set;
  slot_count_t st_adm_free_slots;
  logic st_adm_drainable;
  logic st_adm_truncated;
  logic st_adm_forced;
  logic st_adm_drop_ahead;
  link_mask_t st_rtr_armed_mask;
  link_mask_t rtr_adm_waiting;
  link_mask_t rtr_adm_armed_hold;
  link_mask_t adm_rtr_crowded;
  logic rtr_st_depth_hold;
  logic st_rtr_drop_waiting;
  logic rtr_st_drop_busy;
  logic rtr_st_drop_valid;
  tick_time_t rtr_st_drop_time;
  logic adm_cfg_overload;
  link_mask_t adm_cfg_hold;
  adm_events_t adm_mon_events;


  // Watermark tracker
  logic st_wm_run_start;
  logic st_wm_running;
  logic st_wm_oldest_valid;
  wm_slice_t st_wm_oldest;
  logic wm_st_close_valid;
  slice_id_t wm_st_close_id;
  link_mask_t wm_st_dead_mask;
  logic st_wm_cand_valid;
  wm_candidate_t st_wm_cand;
  logic wm_st_forecast_valid;
  slice_id_t wm_st_forecast_id;
  forecast_t wm_st_forecast;
  link_mask_t wm_cfg_dead_mask;
  link_mask_t wm_mon_timeout;
  link_mask_t wm_adm_passed;

  bw_reset_sync u_core_reset_sync (
      .clk(clk),
      .arst_n(rst_n),
      .rst_n_sync(core_rst_n)
  );

  bw_reset_sync u_apb_reset_sync (
      .clk(pclk),
      .arst_n(presetn),
      .rst_n_sync(apb_rst_n)
  );

  bw_timebase u_timebase (
      .clk(clk),
      .rst_n(core_rst_n),
      .tim_valid(tim_valid),
      .tim_kind(tim_kind),
      .tim_timestamp(tim_timestamp),
      .cfg_tbase_load(cfg_tbase_load),
      .cfg_tbase_time(cfg_tbase_time),
      .tbase_local_time(tbase_local_time),
      .tbase_tick(tbase_tick),
      .tbase_trig_valid(tbase_trig_valid),
      .tbase_trig_time(tbase_trig_time),
      .tbase_trig_negative(tbase_trig_negative)
  );

  // Link receivers
  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    bw_link_rx u_link_rx (
        .clk(clk),
        .rst_n(core_rst_n),
        .phy_rx_valid(phy_rx_valid[link]),
        .phy_rx_data(phy_rx_data[link]),
        .phy_rx_ctrl(phy_rx_ctrl[link]),
        .tbase_rx_local_time(tbase_local_time),
        .st_rx_run_start(st_wm_run_start),
        .rx_rtr_valid(rx_rtr_valid[link]),
        .rtr_rx_ready(rtr_rx_ready[link]),
        .rx_rtr_item(rx_rtr_item[link]),
        .rx_adm_level(rx_adm_level[link]),
        .rx_wm_activity(rx_wm_activity[link]),
        .rx_wm_capture(rx_wm_capture[link]),
        .rx_wm_age(rx_wm_age[link]),
        .rx_mon_events(rx_mon_events[link]),
        .rx_mon_counters(rx_mon_counters[link])
    );

    assign rx_rtr_overflow[link] = rx_mon_events[link].overflow;
  end

  bw_hit_router u_hit_router (
      .clk(clk),
      .rst_n(core_rst_n),
      .rx_rtr_valid(rx_rtr_valid),
      .rtr_rx_ready(rtr_rx_ready),
      .rx_rtr_item(rx_rtr_item),
      .rx_rtr_overflow(rx_rtr_overflow),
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
      .cfg_st_arm_valid(cfg_st_arm_valid),
      .cfg_st_arm_target(cfg_st_arm.target),
      .cfg_st_arm_policy(cfg_st_arm.set.policy),
      .st_cfg_arm_done(st_cfg_arm_done),
      .st_cfg_arm_accepted(st_cfg_arm_accepted),
      .st_rtr_armed_mask(st_rtr_armed_mask),
      .rtr_adm_waiting(rtr_adm_waiting),
      .rtr_adm_armed_hold(rtr_adm_armed_hold),
      .adm_rtr_crowded(adm_rtr_crowded),
      .rtr_st_depth_hold(rtr_st_depth_hold),
      .st_rtr_drop_waiting(st_rtr_drop_waiting),
      .rtr_st_drop_busy(rtr_st_drop_busy),
      .rtr_st_drop_valid(rtr_st_drop_valid),
      .rtr_st_drop_time(rtr_st_drop_time),
      .rtr_st_beyond_tag(rtr_st_beyond_tag),
      .rtr_pa_valid(rtr_pa_valid),
      .rtr_pa_item(rtr_pa_item),
      .pa_rtr_ready(pa_rtr_ready),
      .rtr_wm_valid(rtr_wm_valid),
      .rtr_wm_time(rtr_wm_time),
      .rtr_wm_pending(rtr_wm_pending),
      .rtr_mon_valid(rtr_mon_valid),
      .rtr_mon_event(rtr_mon_event)
  );

  bw_page_assembly u_page_assembly (
      .clk(clk),
      .rst_n(core_rst_n),
      .rtr_pa_valid(rtr_pa_valid),
      .rtr_pa_item(rtr_pa_item),
      .pa_rtr_ready(pa_rtr_ready),
      .bm_pa_page_valid(bm_pa_page_valid),
      .bm_pa_page(bm_pa_page),
      .pa_bm_page_take(pa_bm_page_take),
      .pa_bm_wr_valid(pa_bm_wr_valid),
      .pa_bm_wr(pa_bm_wr),
      .bm_pa_wr_ready(bm_pa_wr_ready),
      .pa_st_chain_valid(pa_st_chain_valid),
      .pa_st_chain_slot(pa_st_chain_slot),
      .pa_st_chain_link(pa_st_chain_link),
      .pa_st_trunc_valid(pa_st_trunc_valid),
      .pa_st_trunc_slot(pa_st_trunc_slot),
      .pa_st_page_valid(pa_st_page_valid),
      .pa_st_page_slot(pa_st_page_slot),
      .pa_mon_valid(pa_mon_valid),
      .pa_mon_event(pa_mon_event)
  );

  bw_buffer_mgr u_buffer_mgr (
      .clk(clk),
      .rst_n(core_rst_n),
      .bm_pa_page_valid(bm_pa_page_valid),
      .bm_pa_page(bm_pa_page),
      .pa_bm_page_take(pa_bm_page_take),
      .pa_bm_wr_valid(pa_bm_wr_valid),
      .pa_bm_wr(pa_bm_wr),
      .bm_pa_wr_ready(bm_pa_wr_ready),
      .bm_st_flush_valid(bm_st_flush_valid),
      .bm_st_flush_slot(bm_st_flush_slot),
      .st_bm_rel_valid(st_bm_rel_valid),
      .st_bm_rel(st_bm_rel),
      .bm_st_rel_ready(bm_st_rel_ready),
      .bm_st_rel_done_valid(bm_st_rel_done_valid),
      .bm_st_rel_done_slot(bm_st_rel_done_slot),
      .cfg_bm_restart(cfg_bm_restart),
      .bm_chain_final_valid(bm_chain_final_valid),
      .bm_chain_final(bm_chain_final),
      .fmt_bm_req_valid(fmt_bm_req_valid),
      .fmt_bm_req(fmt_bm_req),
      .bm_fmt_req_ready(bm_fmt_req_ready),
      .bm_fmt_rsp_valid(bm_fmt_rsp_valid),
      .bm_fmt_rsp(bm_fmt_rsp),
      .bm_mon_occupancy(bm_occupancy),
      .bm_mon_ecc(bm_mon_ecc)
  );

  bw_slice_table u_slice_table (
      .clk(clk),
      .rst_n(core_rst_n),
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
      .tbase_st_local_time(tbase_local_time),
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
      .st_adm_drop_ahead(st_adm_drop_ahead),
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
      .us_st_start_lane(us_fmt_start_valid),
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

  bw_admission u_admission (
      .clk(clk),
      .rst_n(core_rst_n),
      .bm_adm_used(bm_occupancy.used),
      .st_adm_active(st_adm_active),
      .st_adm_set(st_adm_set),
      .st_adm_free_slots(st_adm_free_slots),
      .st_adm_drainable(st_adm_drainable),
      .st_adm_truncated(st_adm_truncated),
      .st_adm_forced(st_adm_forced),
      .st_adm_drop_ahead(st_adm_drop_ahead),
      .rtr_adm_waiting(rtr_adm_waiting),
      .rtr_adm_armed_hold(rtr_adm_armed_hold),
      .wm_adm_dead(wm_cfg_dead_mask),
      .wm_adm_passed(wm_adm_passed),
      .rx_adm_level(rx_adm_level),
      .adm_st_overload(adm_st_overload),
      .adm_st_force(adm_st_force),
      .fe_hold(fe_hold),
      .adm_rtr_crowded(adm_rtr_crowded),
      .adm_cfg_overload(adm_cfg_overload),
      .adm_cfg_hold(adm_cfg_hold),
      .adm_mon_events(adm_mon_events)
  );

  bw_trigger_matcher u_trigger_matcher (
      .clk(clk),
      .rst_n(core_rst_n),
      .tbase_trig_valid(tbase_trig_valid),
      .tbase_trig_time(tbase_trig_time),
      .tbase_trig_negative(tbase_trig_negative),
      .tbase_local_time(tbase_local_time),
      .cfg_trig_latency(cfg_trig_latency[TriggerLatencyW-1:0]),
      .st_trig_start(st_trig_start),
      .st_trig_running(st_trig_running),
      .st_trig_keep_id(st_trig_keep_id),
      .trig_st_look_id(trig_st_look_id),
      .st_trig_look(st_trig_look),
      .trig_st_ev_valid(trig_st_ev_valid),
      .trig_st_ev(trig_st_ev),
      .st_trig_ev_ready(st_trig_ev_ready),
      .trig_st_floor(trig_st_floor),
      .trig_mon_events(trig_mon_events)
  );

  bw_watermark u_watermark (
      .clk(clk),
      .rst_n(core_rst_n),
      .rtr_wm_valid(rtr_wm_valid),
      .rtr_wm_time(rtr_wm_time),
      .rtr_wm_pending(rtr_wm_pending),
      .rx_wm_activity(rx_wm_activity),
      .rx_wm_capture(rx_wm_capture),
      .rx_wm_age(rx_wm_age),
      .cfg_wm_link_timeout(cfg_wm_link_timeout),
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
      .wm_cfg_dead_mask(wm_cfg_dead_mask),
      .wm_adm_passed(wm_adm_passed),
      .wm_mon_timeout(wm_mon_timeout)
  );

  // Formatter lanes, one per uplink
  for (genvar lane = 0; lane < NumUplinks; lane++) begin : g_lane
    bw_formatter u_formatter (
        .clk(clk),
        .rst_n(core_rst_n),
        .us_fmt_start_valid(us_fmt_start_valid[lane]),
        .us_fmt_rec(us_fmt_rec),
        .fmt_us_idle(fmt_us_idle[lane]),
        .fmt_bm_req_valid(fmt_bm_req_valid[lane]),
        .fmt_bm_req(fmt_bm_req[lane]),
        .bm_fmt_req_ready(bm_fmt_req_ready[lane]),
        .bm_fmt_rsp_valid(bm_fmt_rsp_valid[lane]),
        .bm_fmt_rsp(bm_fmt_rsp[lane]),
        .bm_fmt_final_valid(bm_chain_final_valid),
        .bm_fmt_final(bm_chain_final),
        .st_fmt_done_valid(st_fmt_done_valid),
        .st_fmt_done(st_fmt_done),
        .fmt_st_view_slot(fmt_st_view_slot[lane]),
        .st_fmt_view(st_fmt_view[lane]),
        .fmt_us_tvalid(fmt_us_tvalid[lane]),
        .fmt_us_tdata(fmt_us_tdata[lane]),
        .fmt_us_tlast(fmt_us_tlast[lane]),
        .us_fmt_tready(us_fmt_tready[lane]),
        .fmt_st_done_valid(fmt_st_done_valid[lane]),
        .fmt_st_done(fmt_st_done[lane]),
        .fmt_mon_trunc_valid(fmt_mon_trunc_valid[lane]),
        .fmt_mon_trunc(fmt_mon_trunc[lane])
    );
  end

  bw_uplink_sched u_uplink_sched (
      .clk(clk),
      .rst_n(core_rst_n),
      .st_us_rec_valid(st_us_rec_valid),
      .st_us_rec(st_us_rec),
      .us_st_rec_ready(us_st_rec_ready),
      .us_fmt_start_valid(us_fmt_start_valid),
      .us_fmt_rec(us_fmt_rec),
      .fmt_us_idle(fmt_us_idle),
      .fmt_us_tvalid(fmt_us_tvalid),
      .fmt_us_tdata(fmt_us_tdata),
      .fmt_us_tlast(fmt_us_tlast),
      .us_fmt_tready(us_fmt_tready),
      .up_tdata(up_tdata),
      .up_tvalid(up_tvalid),
      .up_tlast(up_tlast),
      .up_tready(up_tready),
      .up_xoff(up_xoff),
      .us_st_last_beat(us_st_last_beat)
  );

  bw_apb_bridge u_apb_bridge (
      .pclk(pclk),
      .presetn(apb_rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .clk(clk),
      .rst_n(core_rst_n),
      .apb_cfg_req_valid(apb_cfg_req_valid),
      .apb_cfg_req(apb_cfg_req),
      .cfg_apb_rsp_valid(cfg_apb_rsp_valid),
      .cfg_apb_rsp(cfg_apb_rsp)
  );

  bw_config u_config (
      .clk(clk),
      .rst_n(core_rst_n),
      .apb_cfg_req_valid(apb_cfg_req_valid),
      .apb_cfg_req(apb_cfg_req),
      .cfg_apb_rsp_valid(cfg_apb_rsp_valid),
      .cfg_apb_rsp(cfg_apb_rsp),
      .cfg_st_start(cfg_st_start),
      .cfg_st_run(cfg_st_run),
      .cfg_st_set(cfg_st_set),
      .cfg_st_stop(cfg_st_stop),
      .cfg_bm_restart(cfg_bm_restart),
      .cfg_st_arm_valid(cfg_st_arm_valid),
      .cfg_st_arm(cfg_st_arm),
      .st_cfg_arm_done(st_cfg_arm_done),
      .st_cfg_arm_accepted(st_cfg_arm_accepted),
      .st_cfg_arm_reason(st_cfg_arm_reason),
      .st_cfg_status(st_cfg_status),
      .cfg_tbase_load(cfg_tbase_load),
      .cfg_tbase_time(cfg_tbase_time),
      .cfg_wm_link_timeout(cfg_wm_link_timeout),
      .cfg_trig_latency(cfg_trig_latency),
      .cfg_mon_req_valid(cfg_mon_req_valid),
      .cfg_mon_req(cfg_mon_req),
      .mon_cfg_rsp_valid(mon_cfg_rsp_valid),
      .mon_cfg_rsp(mon_cfg_rsp),
      .cfg_mon_irq_events(cfg_mon_irq_events),
      .bm_cfg_occupancy(bm_occupancy),
      .wm_cfg_dead_mask(wm_cfg_dead_mask),
      .adm_cfg_overload(adm_cfg_overload),
      .adm_cfg_hold(adm_cfg_hold),
      .st_cfg_trig_busy(st_cfg_trig_busy)
  );

  bw_monitor u_monitor (
      .clk(clk),
      .rst_n(core_rst_n),
      .cfg_mon_req_valid(cfg_mon_req_valid),
      .cfg_mon_req(cfg_mon_req),
      .mon_cfg_rsp_valid(mon_cfg_rsp_valid),
      .mon_cfg_rsp(mon_cfg_rsp),
      .cfg_mon_irq_events(cfg_mon_irq_events),
      .rx_mon_counters(rx_mon_counters),
      .rx_mon_events(rx_mon_events),
      .rtr_mon_valid(rtr_mon_valid),
      .rtr_mon_event(rtr_mon_event),
      .pa_mon_valid(pa_mon_valid),
      .pa_mon_event(pa_mon_event),
      .fmt_mon_trunc_valid(fmt_mon_trunc_valid),
      .fmt_mon_trunc(fmt_mon_trunc),
      .bm_mon_occupancy(bm_occupancy),
      .bm_mon_ecc(bm_mon_ecc),
      .st_mon_latency_valid(st_mon_latency_valid),
      .st_mon_latency_ticks(st_mon_latency_ticks),
      .wm_mon_timeout(wm_mon_timeout),
      .adm_mon_events(adm_mon_events),
      .trig_mon_events(trig_mon_events),
      .tbase_mon_tick(tbase_tick),
      .mon_irq(mon_irq)
  );

  // Synchronize the interrupt into pclk
  bw_sync u_irq_sync (
      .clk(pclk),
      .rst_n(apb_rst_n),
      .d(mon_irq),
      .q(irq)
  );

endmodule
