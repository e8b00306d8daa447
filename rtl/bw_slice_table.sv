// Slice table and reorder window

module bw_slice_table
  import bw_pkg::*;
(

    input logic clk,
    input logic rst_n,

    // Run control and commits
    input logic cfg_st_start,
    input run_start_t cfg_st_run,
    input cfg_set_t cfg_st_set,
    input logic cfg_st_stop,
    input logic cfg_st_arm_valid,
    input arm_req_t cfg_st_arm,
    output logic st_cfg_arm_done,
    output logic st_cfg_arm_accepted,
    output reason_e st_cfg_arm_reason,
    output st_status_t st_cfg_status,
    input tick_time_t tbase_st_local_time,

    // Window events to the router
    output logic st_rtr_open_valid,
    input logic rtr_st_open_ready,
    output win_open_t st_rtr_open,
    output logic st_rtr_close_valid,
    input logic rtr_st_close_ready,
    output slot_t st_rtr_close_slot,
    output link_mask_t st_rtr_next_mask,
    output logic st_rtr_started,
    output logic st_rtr_running,
    output tick_time_t st_rtr_run_start_time,
    output window_tag_t st_rtr_window_tag,
    input logic rtr_st_beyond,
    input logic rtr_st_far,
    input logic rtr_st_depth_hold,
    input window_tag_t rtr_st_beyond_tag,

    // Watermark tracker
    output logic st_wm_run_start,
    output logic st_wm_running,
    output logic st_wm_oldest_valid,
    output wm_slice_t st_wm_oldest,
    input logic wm_st_close_valid,
    input slice_id_t wm_st_close_id,
    input link_mask_t wm_st_dead_mask,
    output logic st_wm_cand_valid,
    output wm_candidate_t st_wm_cand,
    input logic wm_st_forecast_valid,
    input slice_id_t wm_st_forecast_id,
    input forecast_t wm_st_forecast,

    // Chain, page and truncation reports
    input logic pa_st_chain_valid,
    input slot_t pa_st_chain_slot,
    input link_t pa_st_chain_link,
    input logic pa_st_trunc_valid,
    input slot_t pa_st_trunc_slot,
    input logic [1:0] pa_st_page_valid,
    input slot_t [1:0] pa_st_page_slot,
    input logic bm_chain_final_valid,
    input chain_final_t bm_chain_final,

    // Admission control
    input logic adm_st_overload,
    input logic adm_st_force,
    output logic st_adm_active,
    output cfg_set_t st_adm_set,
    output slot_count_t st_adm_free_slots,
    output logic st_adm_drainable,
    output logic st_adm_truncated,
    output logic st_adm_forced,
    output logic st_adm_drop_ahead,
    output link_mask_t st_rtr_armed_mask,
    output logic st_rtr_drop_waiting,
    input logic rtr_st_drop_busy,
    input logic rtr_st_drop_valid,
    input tick_time_t rtr_st_drop_time,

    // Flush completion and release
    input logic bm_st_flush_valid,
    input slot_t bm_st_flush_slot,
    output logic st_bm_rel_valid,
    output release_req_t st_bm_rel,
    input logic bm_st_rel_ready,
    input logic bm_st_rel_done_valid,
    input slot_t bm_st_rel_done_slot,

    // Record dispatch
    output logic st_us_rec_valid,
    output rec_t st_us_rec,
    input logic us_st_rec_ready,
    input logic [NumUplinks-1:0] us_st_start_lane,
    input logic [NumUplinks-1:0] fmt_st_done_valid,
    input lane_done_t [NumUplinks-1:0] fmt_st_done,
    input logic [NumUplinks-1:0] us_st_last_beat,
    output logic st_fmt_done_valid,
    output slice_done_t st_fmt_done,

    // Trigger matcher
    output logic st_trig_start,
    output logic st_trig_running,
    output slice_id_t st_trig_keep_id,
    input slice_id_t trig_st_look_id,
    output trig_look_t st_trig_look,
    input logic trig_st_ev_valid,
    input rec_t trig_st_ev,
    output logic st_trig_ev_ready,
    input tick_time_t trig_st_floor,
    output logic st_cfg_trig_busy,

    // Lane slot views
    input slot_t [NumUplinks-1:0] fmt_st_view_slot,
    output slot_view_t [NumUplinks-1:0] st_fmt_view,

    // Latency measure
    output logic st_mon_latency_valid,
    output logic [31:0] st_mon_latency_ticks
);

  logic local_rst_n;

  // Register the core reset inside the unit
  bw_reset_stage u_reset_stage (
      .clk(clk),
      .rst_n(rst_n),
      .rst_stage_n(local_rst_n)
  );

  import bw_slice_table_pkg::*;

  localparam int unsigned LatencyW = 32;
  localparam int unsigned PartW = 16;
  localparam int unsigned OpenCopies = 4;

  typedef enum logic [1:0] {
    RUN_IDLE = 2'd0,
    RUN_RUNNING = 2'd1,
    RUN_STOPPING = 2'd2
  } run_state_e;

  // Slot array
  slot_state_e [NumSlots-1:0] slot_state_q;
  slot_info_t [NumSlots-1:0] slot_info_q;
  rec_flags_t [NumSlots-1:0] slot_flags_q;
  link_mask_t [NumSlots-1:0] slot_chain_mask_q;
  link_mask_t [NumSlots-1:0] slot_dead_mask_q;
  slot_mask_t slot_busy;
  logic all_slots_free;

  // Run state
  run_state_e run_state_q;
  run_state_e run_state_d;
  run_start_t start_run_q;
  cfg_set_t start_set_q;
  (* keep *) logic start_wm_port_q;
  (* keep *) logic start_trig_port_q;
  logic started_q;
  logic drained_q;
  tick_time_t run_start_time_q;
  logic running;
  logic stopping;
  logic start_fire;
  logic start_fire_d;
  logic stop_fire;
  logic drain_done;

  // Parameter sets and commits
  cfg_set_t cur_set_q;
  epoch_t cur_epoch_q;
  logic armed_q;
  mode_e armed_mode;
  link_mask_t armed_mask;
  logic arm_accept_s1;
  mode_e arm_mode_s1;
  trigger_ticks_t arm_before_s1;

  // Next slice, prepared a cycle ahead of its open
  slice_id_t next_id_q;
  tick_time_t next_start_q;
  cfg_set_t next_set_q;
  link_mask_t next_mask_port;
  epoch_t next_epoch_q;
  logic next_ready_q;
  logic next_load;
  slot_t next_slot;
  logic next_slot_free;
  logic next_free_d;
  logic next_ready_d;

  // Window state
  slice_id_t oldest_next_id;
  depth_t oldest_low;
  depth_t dispatch_low;
  slice_id_t newest_id_q;
  depth_t open_count_q;
  window_tag_t window_tag_q;
  logic open_ready_d;
  (* keep *) logic [OpenCopies-1:0] open_ready_q;
  slot_mask_t open_ready_slot_q;
  (* keep *) slot_mask_t open_ready_state_q;
  slot_mask_t open_slot_hit;
  slot_mask_t open_state_hit;
  logic open_commit;
  logic open_window;
  logic open_events;
  logic open_fire;
  logic open_take;
  logic close_fire;
  logic close_take;
  logic close_by_stop;
  logic close_by_depth;
  slot_t oldest_slot;
  slot_t oldest_next_slot;
  logic oldest_opens;
  wm_slice_t oldest_port_d;
  (* keep *) wm_slice_t oldest_port_q;
  logic oldest_valid_port;
  logic window_full;
  logic window_full_d;
  depth_t next_depth_d;
  logic unclosed;
  logic far_allowed;

  // Admission state
  logic close_by_force;
  logic open_truncated;
  slot_mask_t slot_drainable_d;
  (* keep *) logic drainable_q;
  (* keep *) logic drainable_port_q;
  slot_count_t busy_count_q;
  logic depth_stale_q;
  logic drop_d;
  logic drop_q;
  logic drop_seen_q;
  tick_time_t drop_last_q;
  logic drop_later;
  logic next_at_drop;
  logic next_dropped_q;
  logic adm_truncated_q;
  logic adm_forced_q;

  // Router window events
  logic open_valid_q;
  logic open_valid_port;
  slot_t close_slot_port;
  logic close_valid_q;
  slot_t close_slot_q;

  // Release and the slot views of the triggered path
  slice_id_t release_id_q;
  slot_mask_t release_onehot_q;
  logic rel_load;
  tick_time_t slot_start[NumSlots];
  epoch_t slot_epoch[NumSlots];
  cfg_set_t slot_set[NumSlots];
  rec_flags_t slot_flags[NumSlots];
  link_mask_t slot_chain_mask[NumSlots];
  link_mask_t slot_dead_mask[NumSlots];
  slot_mask_t slot_complete;
  logic hold_done;

  // Early dispatch candidate
  logic cand_valid;
  slice_id_t dispatch_id;
  slot_info_t cand_info;

  // Lane completion and latency
  slot_t lat_st_pick_slot;
  logic [LatencyW-1:0] st_lat_pick_start;
  slice_ticks_t st_lat_pick_ticks;
  slot_mask_t lat_st_pending_slots;
  epoch_t lat_st_emitted_epoch;
  logic unused_local_time_high;
  logic unused_cand_fields;

  // Run control
  assign running = (run_state_q == RUN_RUNNING);
  assign stopping = (run_state_q == RUN_STOPPING);
  assign stop_fire = cfg_st_stop && running;

  assign all_slots_free = ~|slot_busy;
  assign drain_done = stopping && all_slots_free && !unclosed && !open_valid_q && !close_valid_q;

  always_comb begin
    run_state_d = run_state_q;
    if (start_fire) begin
      run_state_d = RUN_RUNNING;
    end else if (stop_fire) begin
      run_state_d = RUN_STOPPING;
    end else if (drain_done) begin
      run_state_d = RUN_IDLE;
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      run_state_q <= RUN_IDLE;
      started_q <= 1'b0;
      drained_q <= 1'b0;
      run_start_time_q <= '0;
    end else begin
      run_state_q <= run_state_d;
      if (start_fire) begin
        started_q <= 1'b1;
        drained_q <= 1'b0;
        run_start_time_q <= start_run_q.start_time;
      end else if (!stop_fire && drain_done) begin
        drained_q <= 1'b1;
      end
    end
  end

  // Register START at the port, so the whole table and every unit that takes the start from it
  // act on it a cycle after the configuration unit. The run values are captured with it, because
  // a commit taken in the START cycle reloads the configuration unit's snapshot at that edge.
  assign start_fire_d = cfg_st_start && (run_state_d == RUN_IDLE);

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      start_fire <= 1'b0;
      start_wm_port_q <= 1'b0;
      start_trig_port_q <= 1'b0;
    end else begin
      start_fire <= start_fire_d;
      start_wm_port_q <= start_fire_d;
      start_trig_port_q <= start_fire_d;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_st_start) begin
      start_run_q <= cfg_st_run;
      start_set_q <= cfg_st_set;
    end
  end

  // Prepare slices, arm commits
  assign next_slot = next_id_q[SlotW-1:0];
  assign next_slot_free = !slot_busy[next_slot];

  bw_slice_table_commit u_commit (
      .clk(clk),
      .rst_n(local_rst_n),
      .cfg_st_run(start_run_q),
      .cfg_st_set(start_set_q),
      .cfg_st_arm_valid(cfg_st_arm_valid),
      .cfg_st_arm(cfg_st_arm),
      .st_cfg_arm_done(st_cfg_arm_done),
      .st_cfg_arm_accepted(st_cfg_arm_accepted),
      .st_cfg_arm_reason(st_cfg_arm_reason),
      .rtr_st_drop_valid(rtr_st_drop_valid),
      .st_commit_start(start_fire),
      .st_commit_stop(stop_fire),
      .st_commit_started(started_q),
      .st_commit_running(running),
      .st_commit_open(open_commit),
      .commit_st_next_ready(next_ready_q),
      .commit_st_next_ready_d(next_ready_d),
      .commit_st_next_load(next_load),
      .commit_st_next_id(next_id_q),
      .commit_st_next_start(next_start_q),
      .commit_st_next_set(next_set_q),
      .commit_st_next_mask(next_mask_port),
      .commit_st_next_epoch(next_epoch_q),
      .commit_st_next_depth_d(next_depth_d),
      .commit_st_newest_id(newest_id_q),
      .commit_st_cur_set(cur_set_q),
      .commit_st_cur_epoch(cur_epoch_q),
      .commit_st_armed(armed_q),
      .commit_st_armed_mode(armed_mode),
      .commit_st_armed_mask(armed_mask),
      .commit_st_arm_accept(arm_accept_s1),
      .commit_st_arm_mode(arm_mode_s1),
      .commit_st_arm_before(arm_before_s1)
  );

  // Find whether the next slice's slot is free after this edge, with a release completing in
  // this cycle counted. The flag is out of date after an open or START, when next_ready_q holds
  // the open back anyway, so the open decision needs no slot decode.
  assign next_free_d = next_slot_free ||
      (bm_st_rel_done_valid && (bm_st_rel_done_slot == next_slot));

  // Form the open decision a cycle ahead from the next state of each of its terms, in one copy
  // for each group of loads and twice for each slot, for its state and its other registers, so
  // that the router's late drop flag only gates it. The next slot cannot move at an edge after
  // which an open is ready, because an open or START first clears next_ready_q. An open offered
  // in this cycle clears next_ready_q too, so only a pending offer is counted.
  assign open_ready_d = (run_state_d == RUN_RUNNING) && next_ready_d &&
      !(open_valid_q && !open_take) && !window_full_d && next_free_d && !drop_d;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      open_ready_q <= '0;
      open_ready_slot_q <= '0;
      open_ready_state_q <= '0;
    end else begin
      open_ready_q <= {OpenCopies{open_ready_d}};
      for (int slot = 0; slot < NumSlots; slot++) begin
        open_ready_slot_q[slot]  <= open_ready_d && (next_slot == SlotW'(slot));
        open_ready_state_q[slot] <= open_ready_d && (next_slot == SlotW'(slot));
      end
    end
  end

  // Open the next slice
  assign open_commit = open_ready_q[0] && !rtr_st_drop_busy;
  assign open_window = open_ready_q[1] && !rtr_st_drop_busy;
  assign open_events = open_ready_q[2] && !rtr_st_drop_busy;
  assign open_fire = open_ready_q[3] && !rtr_st_drop_busy;
  assign open_slot_hit = open_ready_slot_q & {NumSlots{!rtr_st_drop_busy}};
  assign open_state_hit = open_ready_state_q & {NumSlots{!rtr_st_drop_busy}};
  assign open_take = open_valid_q && rtr_st_open_ready;

  // Let a far slide request stand only while nothing can end a head's wait or change the length
  // of the slices that open next. The router withdraws its slide requests while it holds
  // window-depth closes back, and a far credit taken before then is dropped.
  assign far_allowed = running && !armed_q && !arm_accept_s1 && !drop_q && !rtr_st_drop_busy &&
      !rtr_st_depth_hold;

  // Offer opens and closes
  bw_slice_table_window u_window (
      .clk(clk),
      .rst_n(local_rst_n),
      .st_window_first_id(start_run_q.first_slice_id),
      .st_window_start(start_fire),
      .st_window_running(running),
      .st_window_stopping(stopping),
      .st_window_open(open_window),
      .st_window_open_take(open_take),
      .st_window_next_slot(next_slot),
      .st_window_next_id(next_id_q),
      .st_window_next_start(next_start_q),
      .st_window_next_ticks(next_set_q.slice_ticks),
      .st_window_next_mask(next_set_q.link_mask),
      .st_window_next_ready(next_ready_q),
      .st_window_next_load(next_load),
      .st_window_open_truncated(open_truncated),
      .st_window_next_depth_d(next_depth_d),
      .rtr_st_beyond(rtr_st_beyond),
      .rtr_st_far(rtr_st_far),
      .rtr_st_beyond_tag(rtr_st_beyond_tag),
      .st_window_far_allowed(far_allowed),
      .wm_st_close_valid(wm_st_close_valid),
      .wm_st_close_id(wm_st_close_id),
      .adm_st_force(adm_st_force),
      .st_window_drainable(drainable_q),
      .rtr_st_close_ready(rtr_st_close_ready),
      .window_st_open_valid(open_valid_q),
      .window_st_open_valid_port(open_valid_port),
      .window_st_open(st_rtr_open),
      .window_st_close_valid(close_valid_q),
      .window_st_close_slot(close_slot_q),
      .window_st_close_slot_port(close_slot_port),
      .window_st_tag(window_tag_q),
      .window_st_unclosed(unclosed),
      .window_st_oldest_valid(oldest_valid_port),
      .window_st_oldest_next_id(oldest_next_id),
      .window_st_oldest_low(oldest_low),
      .window_st_oldest_slot(oldest_slot),
      .window_st_open_count(open_count_q),
      .window_st_full(window_full),
      .window_st_full_d(window_full_d),
      .window_st_close_fire(close_fire),
      .window_st_close_take(close_take),
      .window_st_close_by_stop(close_by_stop),
      .window_st_close_by_depth(close_by_depth),
      .window_st_close_by_force(close_by_force)
  );

  // Slots, dispatch and release
  bw_slice_table_slots u_slots (
      .clk(clk),
      .rst_n(local_rst_n),
      .st_slots_first_id(start_run_q.first_slice_id),
      .st_slots_start(start_fire),
      .st_slots_running(running),
      .st_slots_open_hit(open_slot_hit),
      .st_slots_open_state_hit(open_state_hit),
      .st_slots_next_id(next_id_q),
      .st_slots_next_start(next_start_q),
      .st_slots_next_epoch(next_epoch_q),
      .st_slots_next_set(next_set_q),
      .st_slots_open_truncated(open_truncated),
      .st_slots_close_fire(close_fire),
      .st_slots_oldest_slot(oldest_slot),
      .st_slots_close_by_depth(close_by_depth),
      .st_slots_close_by_stop(close_by_stop),
      .st_slots_close_by_force(close_by_force),
      .st_slots_close_take(close_take),
      .st_slots_close_slot(close_slot_q),
      .wm_st_dead_mask(wm_st_dead_mask),
      .st_slots_open_pending(open_valid_q),
      .wm_st_forecast_valid(wm_st_forecast_valid),
      .wm_st_forecast_id(wm_st_forecast_id),
      .wm_st_forecast(wm_st_forecast),
      .pa_st_chain_valid(pa_st_chain_valid),
      .pa_st_chain_slot(pa_st_chain_slot),
      .pa_st_chain_link(pa_st_chain_link),
      .pa_st_trunc_valid(pa_st_trunc_valid),
      .pa_st_trunc_slot(pa_st_trunc_slot),
      .bm_st_flush_valid(bm_st_flush_valid),
      .bm_st_flush_slot(bm_st_flush_slot),
      .pa_st_page_valid(pa_st_page_valid),
      .pa_st_page_slot(pa_st_page_slot),
      .bm_chain_final_valid(bm_chain_final_valid),
      .bm_chain_final(bm_chain_final),
      .trig_st_ev_valid(trig_st_ev_valid),
      .trig_st_ev(trig_st_ev),
      .st_trig_ev_ready(st_trig_ev_ready),
      .st_us_rec_valid(st_us_rec_valid),
      .st_us_rec(st_us_rec),
      .us_st_rec_ready(us_st_rec_ready),
      .fmt_st_done_valid(fmt_st_done_valid),
      .fmt_st_done(fmt_st_done),
      .slots_st_cand_valid(cand_valid),
      .slots_st_dispatch_id(dispatch_id),
      .slots_st_dispatch_low(dispatch_low),
      .slots_st_cand_info(cand_info),
      .st_fmt_done_valid(st_fmt_done_valid),
      .st_fmt_done(st_fmt_done),
      .st_slots_hold_done(hold_done),
      .st_slots_latency_pending(lat_st_pending_slots),
      .st_bm_rel_valid(st_bm_rel_valid),
      .st_bm_rel(st_bm_rel),
      .bm_st_rel_ready(bm_st_rel_ready),
      .bm_st_rel_done_valid(bm_st_rel_done_valid),
      .bm_st_rel_done_slot(bm_st_rel_done_slot),
      .slots_st_rel_load(rel_load),
      .slots_st_release_id(release_id_q),
      .slots_st_release_onehot(release_onehot_q),
      .slots_st_state(slot_state_q),
      .slots_st_info(slot_info_q),
      .slots_st_flags(slot_flags_q),
      .slots_st_chain_mask(slot_chain_mask_q),
      .slots_st_dead_mask(slot_dead_mask_q),
      .slots_st_busy(slot_busy)
  );

  // Count busy slots
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      busy_count_q <= '0;
    end else if (open_fire != bm_st_rel_done_valid) begin
      busy_count_q <= open_fire ? busy_count_q + 1'b1 : busy_count_q - 1'b1;
    end
  end

  // Form the drain flag of the next cycle from each slot's state and the events that move it in
  // this cycle, as the slot array moves it. A closed slice can drain while it is closing or still
  // holds a chain. The flag then leaves a flop, because the OR over the slots and their chain
  // masks takes most of the cycle. An open needs no term here, because its slot is free.
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_drainable_d
    logic chains_d;
    logic close_take_here;
    logic flush_here;
    logic release_done_here;

    assign close_take_here = close_take && (close_slot_q == SlotW'(slot));
    assign flush_here = bm_st_flush_valid && (bm_st_flush_slot == SlotW'(slot));
    assign release_done_here = bm_st_rel_done_valid && (bm_st_rel_done_slot == SlotW'(slot));

    assign chains_d = (pa_st_chain_valid && (pa_st_chain_slot == SlotW'(slot))) ||
        (slot_chain_mask_q[slot] != '0);

    always_comb begin
      unique case (slot_state_q[slot])
        SLOT_OPEN: slot_drainable_d[slot] = close_take_here;
        SLOT_CLOSING: slot_drainable_d[slot] = !flush_here || chains_d;
        SLOT_COMPLETE, SLOT_DISPATCHED: slot_drainable_d[slot] = chains_d;
        SLOT_RELEASING: slot_drainable_d[slot] = !release_done_here && chains_d;
        default: slot_drainable_d[slot] = 1'b0;
      endcase
    end
  end

  // Keep one copy for the admission port and one for the forced close
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      drainable_q <= 1'b0;
      drainable_port_q <= 1'b0;
    end else begin
      drainable_q <= |slot_drainable_d;
      drainable_port_q <= |slot_drainable_d;
    end
  end

  // Truncate a slice at open under overload, or when a waiting hit of it was dropped
  assign open_truncated = (adm_st_overload && (next_set_q.policy == POLICY_TRUNCATE)) ||
      next_dropped_q;

  // Drop waiting hits under TRUNCATE while the next slice cannot open. Each reported drop makes
  // the next set reload, so the drop must not wait for it or the receivers overflow at full load.
  // The depth of the next set is out of date in the cycle after an open, a commit or START. An
  // open on its way stops the drops only when its slice is not truncated, because the router may
  // still place hits in it.
  //
  // Keep dropping under HOLD while the next slice starts at or before an earlier dropped hit.
  // That slice is truncated anyway, and after a long stall under TRUNCATE the window lags far
  // behind links that were never held, so their receivers overflow before the hold of a new HOLD
  // epoch reaches the front ends.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      depth_stale_q <= 1'b0;
    end else begin
      depth_stale_q <= open_fire || arm_accept_s1 || start_fire;
    end
  end

  assign drop_d = running && adm_st_overload &&
      ((cur_set_q.policy == POLICY_TRUNCATE) || next_dropped_q) &&
      (!next_slot_free || (window_full && !depth_stale_q)) &&
      !(open_valid_q && !st_rtr_open.truncated);

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= drop_d;
    end
  end

  // Keep the latest dropped hit time. Every slice that opens at or before it is truncated. The
  // compare is formed in 16-bit parts, because synthesis builds each part as a ripple.
  assign drop_later = (rtr_st_drop_time[TimeW-1:2*PartW] > drop_last_q[TimeW-1:2*PartW]) ||
      ((rtr_st_drop_time[TimeW-1:2*PartW] == drop_last_q[TimeW-1:2*PartW]) &&
       ((rtr_st_drop_time[2*PartW-1:PartW] > drop_last_q[2*PartW-1:PartW]) ||
        ((rtr_st_drop_time[2*PartW-1:PartW] == drop_last_q[2*PartW-1:PartW]) &&
         (rtr_st_drop_time[PartW-1:0] > drop_last_q[PartW-1:0]))));

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      drop_seen_q <= 1'b0;
      drop_last_q <= '0;
    end else if (start_fire) begin
      drop_seen_q <= 1'b0;
    end else if (rtr_st_drop_valid && (!drop_seen_q || drop_later)) begin
      drop_seen_q <= 1'b1;
      drop_last_q <= rtr_st_drop_time;
    end
  end

  // Compare with the next start, in 16-bit parts as above
  assign next_at_drop = (next_start_q[TimeW-1:2*PartW] < drop_last_q[TimeW-1:2*PartW]) ||
      ((next_start_q[TimeW-1:2*PartW] == drop_last_q[TimeW-1:2*PartW]) &&
       ((next_start_q[2*PartW-1:PartW] < drop_last_q[2*PartW-1:PartW]) ||
        ((next_start_q[2*PartW-1:PartW] == drop_last_q[2*PartW-1:PartW]) &&
         (next_start_q[PartW-1:0] <= drop_last_q[PartW-1:0]))));

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      next_dropped_q <= 1'b0;
    end else if (next_load) begin
      next_dropped_q <= drop_seen_q && next_at_drop;
    end
  end

  // Keep overload set while the next slice starts at or before a dropped hit
  assign st_adm_drop_ahead = next_dropped_q;

  // Triggered hold and lookups
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_view
    assign slot_start[slot] = slot_info_q[slot].start;
    assign slot_epoch[slot] = slot_info_q[slot].epoch;
    assign slot_set[slot] = slot_info_q[slot].set;
    assign slot_flags[slot] = slot_flags_q[slot];
    assign slot_chain_mask[slot] = slot_chain_mask_q[slot];
    assign slot_dead_mask[slot] = slot_dead_mask_q[slot];
    assign slot_complete[slot] = (slot_state_q[slot] == SLOT_COMPLETE) ||
        (slot_state_q[slot] == SLOT_DISPATCHED);
  end

  bw_slice_table_events u_events (
      .clk(clk),
      .rst_n(local_rst_n),
      .slot_start(slot_start),
      .slot_epoch(slot_epoch),
      .slot_set(slot_set),
      .slot_chain_mask(slot_chain_mask),
      .slot_dead_mask(slot_dead_mask),
      .slot_flags(slot_flags),
      .slot_complete(slot_complete),
      .slot_busy(slot_busy),
      .st_started(started_q),
      .st_running(running),
      .st_next_id(next_id_q),
      .st_keep_id(release_id_q),
      .st_keep_onehot(release_onehot_q),
      .st_cur_mode(cur_set_q.mode),
      .st_armed(armed_q),
      .st_armed_mode(armed_mode),
      .st_open_fire(open_events),
      .st_open_slot(next_slot),
      .st_open_mode(next_set_q.mode),
      .st_open_before(next_set_q.trigger_before),
      .st_arm_accept(arm_accept_s1),
      .st_arm_mode(arm_mode_s1),
      .st_arm_before(arm_before_s1),
      .st_rel_load(rel_load),
      .trig_st_floor(trig_st_floor),
      .ev_st_hold_done(hold_done),
      .trig_st_look_id(trig_st_look_id),
      .st_trig_look(st_trig_look),
      .fmt_st_view_slot(fmt_st_view_slot),
      .st_fmt_view(st_fmt_view),
      .st_cfg_trig_busy(st_cfg_trig_busy)
  );

  assign st_trig_start = start_trig_port_q;
  assign st_trig_running = running;
  assign st_trig_keep_id = release_id_q;

  // Load the oldest slice's fields for the tracker from the slot that is oldest after this edge.
  // A slice that opens into that slot in the same cycle is taken from the open, because its slot
  // is written only at the edge.
  assign oldest_next_slot = oldest_slot + 1'b1;
  assign oldest_opens = open_fire && (next_slot == (close_fire ? oldest_next_slot : oldest_slot));

  always_comb begin
    oldest_port_d = oldest_port_q;
    if (start_fire) begin
      oldest_port_d.slice_id = start_run_q.first_slice_id;
    end else if (close_fire) begin
      oldest_port_d.slice_id = oldest_next_id;
      oldest_port_d.start = slot_info_q[oldest_next_slot].start;
      oldest_port_d.ticks = slot_info_q[oldest_next_slot].set.slice_ticks;
      oldest_port_d.link_mask = slot_info_q[oldest_next_slot].set.link_mask;
    end

    if (oldest_opens) begin
      oldest_port_d.start = next_start_q;
      oldest_port_d.ticks = next_set_q.slice_ticks;
      oldest_port_d.link_mask = next_set_q.link_mask;
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      oldest_port_q <= '0;
    end else begin
      oldest_port_q <= oldest_port_d;
    end
  end

  // Completions and latency
  assign st_lat_pick_start = slot_info_q[lat_st_pick_slot].start[LatencyW-1:0];
  assign st_lat_pick_ticks = slot_info_q[lat_st_pick_slot].set.slice_ticks;

  bw_slice_table_latency #(
      .LatencyW(LatencyW)
  ) u_latency (
      .clk(clk),
      .rst_n(local_rst_n),
      .st_lat_run_start(start_fire),
      .st_lat_local_time(tbase_st_local_time[LatencyW-1:0]),
      .us_st_start_lane(us_st_start_lane),
      .st_lat_rec_epoch(st_us_rec.epoch),
      .fmt_st_done_valid(fmt_st_done_valid),
      .fmt_st_done(fmt_st_done),
      .us_st_last_beat(us_st_last_beat),
      .lat_st_pick_slot(lat_st_pick_slot),
      .st_lat_pick_start(st_lat_pick_start),
      .st_lat_pick_ticks(st_lat_pick_ticks),
      .lat_st_pending_slots(lat_st_pending_slots),
      .lat_st_emitted_epoch(lat_st_emitted_epoch),
      .st_mon_latency_valid(st_mon_latency_valid),
      .st_mon_latency_ticks(st_mon_latency_ticks)
  );

  // Latency needs only the low bits of local time
  assign unused_local_time_high = ^tbase_st_local_time[TimeW-1:LatencyW];

  // Drive outputs. The drained flag falls as the registered START acts, a cycle before the run
  // state moves, so the configuration unit refuses a second START in that cycle.
  assign st_cfg_status.running = running;
  assign st_cfg_status.drained = drained_q && !start_fire;
  assign st_cfg_status.newest_slice_id = newest_id_q;
  assign st_cfg_status.opened_epoch = cur_epoch_q;
  assign st_cfg_status.emitted_epoch = lat_st_emitted_epoch;
  assign st_cfg_status.open_count = open_count_q;

  assign st_rtr_open_valid = open_valid_port;
  assign st_rtr_close_valid = close_valid_q;
  assign st_rtr_close_slot = close_slot_port;
  assign st_rtr_next_mask = next_mask_port;
  assign st_rtr_started = started_q;
  assign st_rtr_running = running;
  assign st_rtr_run_start_time = run_start_time_q;
  assign st_rtr_window_tag = window_tag_q;

  assign st_wm_run_start = start_wm_port_q;
  assign st_wm_running = running;
  assign st_wm_oldest_valid = oldest_valid_port;
  assign st_wm_oldest = oldest_port_q;

  // Show the tracker the candidate
  assign st_wm_cand_valid = cand_valid;
  assign st_wm_cand.slice_id = dispatch_id;
  assign st_wm_cand.start = cand_info.start;
  assign st_wm_cand.ticks = cand_info.set.slice_ticks;
  assign st_wm_cand.link_mask = cand_info.set.link_mask;

  // The tracker needs no ID or epoch from the candidate copy
  assign unused_cand_fields = ^{cand_info.slice_id, cand_info.epoch};
  assign st_wm_cand.older = dispatch_low - oldest_low;
  assign st_wm_cand.window_full = window_full;
  assign st_wm_cand.newest_end = next_start_q;
  assign st_wm_cand.next_mask = next_set_q.link_mask;

  assign st_adm_active = running || stopping;
  assign st_adm_set = cur_set_q;
  assign st_adm_free_slots = slot_count_t'(NumSlots) - busy_count_q;
  assign st_adm_drainable = drainable_port_q;
  assign st_rtr_armed_mask = armed_q ? armed_mask : '0;
  assign st_rtr_drop_waiting = drop_q;

  // Register the truncation and forced close events for admission control
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      adm_truncated_q <= 1'b0;
      adm_forced_q <= 1'b0;
    end else begin
      adm_truncated_q <= (open_fire && open_truncated) ||
          (pa_st_trunc_valid && !slot_flags_q[pa_st_trunc_slot].truncated);
      adm_forced_q <= close_fire && close_by_force;
    end
  end

  assign st_adm_truncated = adm_truncated_q;
  assign st_adm_forced = adm_forced_q;

endmodule
