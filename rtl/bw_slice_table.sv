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
    input window_tag_t rtr_st_beyond_tag,

    // Watermark tracker
    output logic st_wm_run_start,
    output logic st_wm_running,
    output logic st_wm_oldest_valid,
    output wm_slice_t st_wm_oldest,
    input logic wm_st_close_valid,
    input slice_id_t wm_st_close_id,
    input link_mask_t wm_st_dead_mask,

    // Chain and truncation reports
    input logic  pa_st_chain_valid,
    input slot_t pa_st_chain_slot,
    input link_t pa_st_chain_link,
    input logic  pa_st_trunc_valid,
    input slot_t pa_st_trunc_slot,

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

    // Dispatch
    output logic st_us_rec_valid,
    output rec_t st_us_rec,
    input logic us_st_rec_ready,
    input logic [NumUplinks-1:0] fmt_st_done_valid,
    input lane_done_t [NumUplinks-1:0] fmt_st_done,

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

    // Slot views for the lanes' event walks
    input slot_t [NumUplinks-1:0] fmt_st_view_slot,
    output slot_view_t [NumUplinks-1:0] st_fmt_view,

    // Latency
    output logic st_mon_latency_valid,
    output logic [31:0] st_mon_latency_ticks
);

  localparam int unsigned ReadersW = 3;
  localparam int unsigned LatencyW = 32;
  localparam int unsigned TimeHighW = TimeW - SliceTicksW;

  typedef enum logic [2:0] {
    SLOT_FREE = 3'd0,
    SLOT_OPEN = 3'd1,
    SLOT_CLOSING = 3'd2,
    SLOT_COMPLETE = 3'd3,
    SLOT_DISPATCHED = 3'd4,
    SLOT_RELEASING = 3'd5
  } slot_state_e;

  typedef enum logic [1:0] {
    RUN_IDLE = 2'd0,
    RUN_RUNNING = 2'd1,
    RUN_STOPPING = 2'd2
  } run_state_e;

  // Written once, when the slice opens
  typedef struct packed {
    slice_id_t slice_id;
    tick_time_t start;
    epoch_t epoch;
    cfg_set_t set;
  } slot_info_t;

  // Slot array
  slot_state_e slot_state_q[NumSlots];
  slot_info_t slot_info_q[NumSlots];
  rec_flags_t slot_flags_q[NumSlots];
  link_mask_t slot_chain_mask_q[NumSlots];
  link_mask_t slot_poison_mask_q[NumSlots];
  link_mask_t slot_dead_mask_q[NumSlots];
  logic [ReadersW-1:0] slot_readers_q[NumSlots];

  // Run state
  run_state_e run_state_q;
  logic started_q;
  logic drained_q;
  tick_time_t run_start_time_q;
  logic running;
  logic stopping;
  logic start_fire;
  logic stop_fire;
  logic drain_done;

  // Parameter sets and commits
  cfg_set_t cur_set_q;
  epoch_t cur_epoch_q;
  logic armed_q;
  slice_id_t armed_target_q;
  cfg_set_t armed_set_q;

  // Next slice, prepared a cycle ahead of its open
  slice_id_t next_id_q;
  tick_time_t next_start_q;
  cfg_set_t next_set_q;
  epoch_t next_epoch_q;
  logic next_armed_q;
  logic next_ready_q;
  logic next_armed_d;
  logic next_load;
  slot_t next_slot;
  logic next_slot_free;
  logic [SliceTicksW:0] start_low_sum;
  logic [TimeHighW-1:0] start_high_sum;

  // Window
  slice_id_t oldest_id_q;
  slice_id_t newest_id_q;
  depth_t open_count_q;
  window_tag_t window_tag_q;
  logic open_fire;
  logic open_take;
  logic close_fire;
  logic close_take;
  logic close_by_stop;
  logic close_by_depth;
  logic close_by_watermark;
  slot_t oldest_slot;
  logic window_full;
  logic beyond_seen;
  logic unclosed;

  // Admission
  logic close_by_force;
  logic open_truncated;
  logic drainable;
  slot_mask_t slot_drainable;
  slot_count_t busy_count_q;
  logic depth_stale_q;
  logic drop_d;
  logic drop_q;
  logic drop_seen_q;
  tick_time_t drop_last_q;
  logic next_dropped_q;

  // Router window events
  logic open_valid_q;
  win_open_t open_q;
  logic close_valid_q;
  slot_t close_slot_q;

  // Commit arming
  logic arm_valid_s1;
  arm_req_t arm_s1;
  slice_id_t arm_distance_s1;
  logic arm_target_opened_s1;
  logic arm_busy_s1;
  logic arm_accept_s1;
  reason_e arm_reason_s1;
  logic arm_done_q;
  logic arm_accepted_q;
  reason_e arm_reason_q;

  // Dispatch of slice records and events
  slice_id_t dispatch_id_q;
  slot_t dispatch_slot;
  logic rec_valid_q;
  rec_t rec_q;
  logic rec_load;
  logic rec_take;
  logic slice_ready;
  logic slice_skip;
  logic event_turn_q;
  logic event_load;
  tick_time_t slot_start[NumSlots];
  epoch_t slot_epoch[NumSlots];
  cfg_set_t slot_set[NumSlots];
  slot_mask_t slot_complete;
  logic hold_done;

  // Release
  slice_id_t release_id_q;
  slot_t release_slot;
  logic rel_valid_q;
  release_req_t rel_q;
  logic rel_load;
  logic rel_take;

  // Lane completion and latency
  slot_t lat_st_pick_slot;
  logic [LatencyW-1:0] st_lat_pick_start;
  slice_ticks_t st_lat_pick_ticks;
  epoch_t st_lat_pick_epoch;
  slot_mask_t lat_st_pending_slots;
  epoch_t lat_st_emitted_epoch;
  logic unused_local_time_high;

  // Per-slot events, one-hot
  slot_mask_t open_hit;
  slot_mask_t close_decide_hit;
  slot_mask_t close_take_hit;
  slot_mask_t flush_hit;
  slot_mask_t chain_hit;
  slot_mask_t trunc_hit;
  slot_mask_t dispatch_hit;
  slot_mask_t event_hit;
  slot_mask_t release_hit;
  slot_mask_t release_done_hit;
  slot_mask_t slot_busy;
  logic all_slots_free;

  // A record covers slot_count slots from its first, modulo 32
  function automatic logic slot_covered(slot_t slot, slot_t first, slot_count_t count);
    slot_t distance;
    distance = slot - first;
    return slot_count_t'(distance) < count;
  endfunction

  // Run control
  assign running = (run_state_q == RUN_RUNNING);
  assign stopping = (run_state_q == RUN_STOPPING);
  assign start_fire = cfg_st_start && (run_state_q == RUN_IDLE);
  assign stop_fire = cfg_st_stop && running;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_busy
    assign slot_busy[slot] = (slot_state_q[slot] != SLOT_FREE);
  end

  assign all_slots_free = ~|slot_busy;
  assign drain_done = stopping && all_slots_free && !unclosed && !open_valid_q && !close_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_state_q <= RUN_IDLE;
      started_q <= 1'b0;
      drained_q <= 1'b0;
      run_start_time_q <= '0;
    end else begin
      if (start_fire) begin
        run_state_q <= RUN_RUNNING;
        started_q <= 1'b1;
        drained_q <= 1'b0;
        run_start_time_q <= cfg_st_run.start_time;
      end else if (stop_fire) begin
        run_state_q <= RUN_STOPPING;
      end else if (drain_done) begin
        run_state_q <= RUN_IDLE;
        drained_q   <= 1'b1;
      end
    end
  end

  // Pick the set for the next slice
  assign next_armed_d = armed_q && (armed_target_q == next_id_q);
  assign next_load = !next_ready_q;
  assign next_slot = next_id_q[SlotW-1:0];
  assign next_slot_free = !slot_busy[next_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_set_q   <= '0;
      next_epoch_q <= '0;
      next_armed_q <= 1'b0;
    end else if (next_load) begin
      next_set_q   <= next_armed_d ? armed_set_q : cur_set_q;
      next_epoch_q <= cur_epoch_q + EpochW'(next_armed_d);
      next_armed_q <= next_armed_d;
    end
  end

  // Invalidate the prepared set whenever its inputs change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_ready_q <= 1'b0;
    end else begin
      next_ready_q <= !(open_fire || arm_accept_s1 || start_fire || rtr_st_drop_valid);
    end
  end

  // Open the next slice
  assign window_full = (open_count_q >= next_set_q.depth);
  assign open_fire = running && next_ready_q && !open_valid_q && !window_full && next_slot_free &&
      !drop_q && !rtr_st_drop_busy;
  assign open_take = open_valid_q && rtr_st_open_ready;

  // Advance the start by a short add and an increment to keep the carry chain out of a 48-bit add
  assign start_low_sum = {1'b0, next_start_q[SliceTicksW-1:0]} + {1'b0, next_set_q.slice_ticks};
  assign start_high_sum = next_start_q[TimeW-1:SliceTicksW] + TimeHighW'(start_low_sum[SliceTicksW]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_id_q <= '0;
      next_start_q <= '0;
      newest_id_q <= '0;
      cur_set_q <= '0;
      cur_epoch_q <= '0;
    end else if (start_fire) begin
      next_id_q <= cfg_st_run.first_slice_id;
      next_start_q <= cfg_st_run.start_time;
      cur_set_q <= cfg_st_set;
      cur_epoch_q <= '0;
    end else if (open_fire) begin
      next_id_q <= next_id_q + 1'b1;
      next_start_q <= {start_high_sum, start_low_sum[SliceTicksW-1:0]};
      newest_id_q <= next_id_q;
      cur_set_q <= next_set_q;
      cur_epoch_q <= next_epoch_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= 1'b0;
      open_q <= '0;
    end else if (open_fire) begin
      open_valid_q <= 1'b1;
      open_q.slot <= next_slot;
      open_q.slice_id <= next_id_q;
      open_q.start <= next_start_q;
      open_q.ticks <= next_set_q.slice_ticks;
      open_q.link_mask <= next_set_q.link_mask;
      open_q.truncated <= open_truncated;
    end else if (open_take) begin
      open_valid_q <= 1'b0;
    end
  end

  // Close the oldest open slice. A watermark result counts only for the slice it was computed
  // for, and a slide request only for the window view the router computed it against.
  assign unclosed = (oldest_id_q != next_id_q);
  assign oldest_slot = oldest_id_q[SlotW-1:0];
  assign beyond_seen = rtr_st_beyond && (rtr_st_beyond_tag == window_tag_q);
  assign close_by_stop = stopping;
  assign close_by_watermark = running && wm_st_close_valid && (wm_st_close_id == oldest_id_q);
  assign close_by_depth = running && beyond_seen && next_ready_q && window_full &&
      !close_by_watermark;
  assign close_by_force = running && adm_st_force && !drainable && !close_by_depth &&
      !close_by_watermark;

  // A close waits while an open is offered, so the router never sees a close before its open
  assign close_fire = !close_valid_q && !open_valid_q && unclosed &&
      (close_by_stop || close_by_depth || close_by_watermark || close_by_force);
  assign close_take = close_valid_q && rtr_st_close_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_id_q <= '0;
    end else if (start_fire) begin
      oldest_id_q <= cfg_st_run.first_slice_id;
    end else if (close_fire) begin
      oldest_id_q <= oldest_id_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_q <= 1'b0;
      close_slot_q  <= '0;
    end else if (close_fire) begin
      close_valid_q <= 1'b1;
      close_slot_q  <= oldest_id_q[SlotW-1:0];
    end else if (close_take) begin
      close_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_count_q <= '0;
    end else if (open_fire != close_take) begin
      open_count_q <= open_fire ? open_count_q + 1'b1 : open_count_q - 1'b1;
    end
  end

  // Tag the router's window view. The tag moves with every open the router takes and with
  // every new next set, so the router's end and next mask change together with it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_tag_q <= '0;
    end else if (open_take || next_load) begin
      window_tag_q <= window_tag_q + 1'b1;
    end
  end

  // Register the arm request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_s1 <= 1'b0;
    end else begin
      arm_valid_s1 <= cfg_st_arm_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_st_arm_valid) begin
      arm_s1 <= cfg_st_arm;
    end
  end

  // Decide the arm against this cycle's open, in the order of the reason codes
  assign arm_distance_s1 = arm_s1.target - next_id_q;
  assign arm_target_opened_s1 = started_q &&
      (arm_distance_s1[SliceIdW-1] || (open_fire && (arm_s1.target == next_id_q)));
  assign arm_busy_s1 = armed_q && !(open_fire && next_armed_q);

  always_comb begin
    arm_reason_s1 = REASON_NONE;
    if (arm_target_opened_s1) begin
      arm_reason_s1 = REASON_TARGET_OPENED;
    end else if (arm_busy_s1) begin
      arm_reason_s1 = REASON_ARMED;
    end else if (!running) begin
      arm_reason_s1 = REASON_NOT_RUNNING;
    end
  end

  assign arm_accept_s1 = arm_valid_s1 && (arm_reason_s1 == REASON_NONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_done_q <= 1'b0;
      arm_accepted_q <= 1'b0;
      arm_reason_q <= REASON_NONE;
    end else begin
      arm_done_q <= arm_valid_s1;
      if (arm_valid_s1) begin
        arm_accepted_q <= arm_accept_s1;
        arm_reason_q   <= arm_reason_s1;
      end
    end
  end

  // Hold the armed set until its target opens
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (start_fire || stop_fire) begin
      armed_q <= 1'b0;
    end else if (arm_accept_s1) begin
      armed_q <= 1'b1;
    end else if (open_fire && next_armed_q) begin
      armed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_target_q <= '0;
      armed_set_q <= '0;
    end else if (arm_accept_s1) begin
      armed_target_q <= arm_s1.target;
      armed_set_q <= arm_s1.set;
    end
  end

  // Dispatch complete slices in ID order, passing over triggered ones, which only events read
  assign dispatch_slot = dispatch_id_q[SlotW-1:0];
  assign slice_ready = (slot_state_q[dispatch_slot] == SLOT_COMPLETE) &&
      (slot_info_q[dispatch_slot].set.mode == MODE_STREAMING);
  assign slice_skip = (slot_state_q[dispatch_slot] == SLOT_COMPLETE) &&
      (slot_info_q[dispatch_slot].set.mode == MODE_TRIGGERED);

  // Alternate between slice records and events when both wait
  assign event_load = !rec_valid_q && trig_st_ev_valid && (!slice_ready || event_turn_q);
  assign rec_load = !rec_valid_q && slice_ready && !event_load;
  assign rec_take = rec_valid_q && us_st_rec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_turn_q <= 1'b0;
    end else if (event_load || rec_load) begin
      event_turn_q <= rec_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_id_q <= '0;
    end else if (start_fire) begin
      dispatch_id_q <= cfg_st_run.first_slice_id;
    end else if (rec_load || slice_skip) begin
      dispatch_id_q <= dispatch_id_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      rec_q <= '0;
    end else if (event_load) begin
      rec_valid_q <= 1'b1;
      rec_q <= trig_st_ev;
    end else if (rec_load) begin
      rec_valid_q <= 1'b1;
      rec_q.is_event <= 1'b0;
      rec_q.slot <= dispatch_slot;
      rec_q.slot_count <= slot_count_t'(1);
      rec_q.trigger_before <= slot_info_q[dispatch_slot].set.trigger_before;
      rec_q.slice_id <= slot_info_q[dispatch_slot].slice_id;
      rec_q.epoch <= slot_info_q[dispatch_slot].epoch;
      rec_q.start <= slot_info_q[dispatch_slot].start;
      rec_q.ticks <= slot_info_q[dispatch_slot].set.slice_ticks;
      rec_q.mode <= slot_info_q[dispatch_slot].set.mode;
      rec_q.uplinks <= slot_info_q[dispatch_slot].set.uplinks;
      rec_q.link_mask <= slot_info_q[dispatch_slot].set.link_mask;
      rec_q.chain_mask <= slot_chain_mask_q[dispatch_slot];
      rec_q.dead_mask <= slot_dead_mask_q[dispatch_slot];
      rec_q.flags <= slot_flags_q[dispatch_slot];
    end else if (rec_take) begin
      rec_valid_q <= 1'b0;
    end
  end

  // Release in ID order once the reader count is back to zero
  assign release_slot = release_id_q[SlotW-1:0];

  // Wait for the latency read of the slice before its slot can be reused, and keep a
  // triggered slice until no pending or later trigger can reach it
  assign rel_load = !rel_valid_q && (slot_state_q[release_slot] == SLOT_DISPATCHED) &&
      (slot_readers_q[release_slot] == '0) && !lat_st_pending_slots[release_slot] &&
      ((slot_info_q[release_slot].set.mode == MODE_STREAMING) || hold_done);
  assign rel_take = rel_valid_q && bm_st_rel_ready;

  // Advance at the load, so the matcher never looks up a slice being released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_id_q <= '0;
    end else if (start_fire) begin
      release_id_q <= cfg_st_run.first_slice_id;
    end else if (rel_load) begin
      release_id_q <= release_id_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_q <= 1'b0;
      rel_q <= '0;
    end else if (rel_load) begin
      rel_valid_q <= 1'b1;
      rel_q.slot <= release_slot;
      rel_q.chain_mask <= slot_chain_mask_q[release_slot];
      rel_q.poison_mask <= slot_poison_mask_q[release_slot];
    end else if (rel_take) begin
      rel_valid_q <= 1'b0;
    end
  end

  // Decode slot events
  always_comb begin
    open_hit = '0;
    close_decide_hit = '0;
    close_take_hit = '0;
    flush_hit = '0;
    chain_hit = '0;
    trunc_hit = '0;
    dispatch_hit = '0;
    event_hit = '0;
    release_hit = '0;
    release_done_hit = '0;
    open_hit[next_slot] = open_fire;
    close_decide_hit[oldest_slot] = close_fire;
    close_take_hit[close_slot_q] = close_take;
    flush_hit[bm_st_flush_slot] = bm_st_flush_valid;
    chain_hit[pa_st_chain_slot] = pa_st_chain_valid;
    trunc_hit[pa_st_trunc_slot] = pa_st_trunc_valid;
    dispatch_hit[dispatch_slot] = rec_load || slice_skip;
    for (int slot = 0; slot < NumSlots; slot++) begin
      event_hit[slot] = event_load &&
          slot_covered(SlotW'(slot), trig_st_ev.slot, trig_st_ev.slot_count);
    end
    release_hit[rel_q.slot] = rel_take;
    release_done_hit[bm_st_rel_done_slot] = bm_st_rel_done_valid;
  end

  // Slot state and per-slot records
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    slot_state_e state_d;
    logic [ReadersW-1:0] done_count;
    link_mask_t done_poison;

    always_comb begin
      state_d = slot_state_q[slot];
      unique case (slot_state_q[slot])
        SLOT_FREE: if (open_hit[slot]) state_d = SLOT_OPEN;
        SLOT_OPEN: if (close_take_hit[slot]) state_d = SLOT_CLOSING;
        SLOT_CLOSING: if (flush_hit[slot]) state_d = SLOT_COMPLETE;
        SLOT_COMPLETE: if (dispatch_hit[slot]) state_d = SLOT_DISPATCHED;
        SLOT_DISPATCHED: if (release_hit[slot]) state_d = SLOT_RELEASING;
        SLOT_RELEASING: if (release_done_hit[slot]) state_d = SLOT_FREE;
        default: state_d = SLOT_FREE;
      endcase
    end

    // Count lane completions for this slot
    always_comb begin
      done_count  = '0;
      done_poison = '0;
      for (int lane = 0; lane < NumUplinks; lane++) begin
        if (fmt_st_done_valid[lane] &&
            slot_covered(SlotW'(slot), fmt_st_done[lane].slot, fmt_st_done[lane].slot_count)) begin
          done_count  = done_count + 1'b1;
          done_poison = done_poison | fmt_st_done[lane].poison_mask;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_state_q[slot] <= SLOT_FREE;
      end else begin
        slot_state_q[slot] <= state_d;
      end
    end

    always_ff @(posedge clk) begin
      if (open_hit[slot]) begin
        slot_info_q[slot].slice_id <= next_id_q;
        slot_info_q[slot].start <= next_start_q;
        slot_info_q[slot].epoch <= next_epoch_q;
        slot_info_q[slot].set <= next_set_q;
      end
    end

    // Record flags and chains while the slice fills
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_flags_q[slot] <= '0;
        slot_chain_mask_q[slot] <= '0;
      end else if (open_hit[slot]) begin
        slot_flags_q[slot] <= '{truncated: open_truncated, default: 1'b0};
        slot_chain_mask_q[slot] <= '0;
      end else begin
        if (close_decide_hit[slot]) begin
          slot_flags_q[slot].closed_by_depth <= close_by_depth;
          slot_flags_q[slot].run_stop <= close_by_stop;
          slot_flags_q[slot].forced <= close_by_force;
        end
        if (trunc_hit[slot]) begin
          slot_flags_q[slot].truncated <= 1'b1;
        end
        if (chain_hit[slot]) begin
          slot_chain_mask_q[slot][pa_st_chain_link] <= 1'b1;
        end
      end
    end

    // Take the links dead at close
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_dead_mask_q[slot] <= '0;
      end else if (close_decide_hit[slot]) begin
        slot_dead_mask_q[slot] <= wm_st_dead_mask & slot_info_q[slot].set.link_mask;
      end
    end

    // Count readers and collect poisoned chains
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_readers_q[slot] <= '0;
        slot_poison_mask_q[slot] <= '0;
      end else if (open_hit[slot]) begin
        slot_readers_q[slot] <= '0;
        slot_poison_mask_q[slot] <= '0;
      end else begin
        if ((dispatch_hit[slot] && !slice_skip) || event_hit[slot] || (done_count != '0)) begin
          slot_readers_q[slot] <= slot_readers_q[slot] +
              ReadersW'((dispatch_hit[slot] && !slice_skip) || event_hit[slot]) - done_count;
        end
        if (done_count != '0) begin
          slot_poison_mask_q[slot] <= slot_poison_mask_q[slot] | done_poison;
        end
      end
    end
  end

  // Count busy slots, which run from the oldest unreleased slice to the next one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_count_q <= '0;
    end else if (open_fire != bm_st_rel_done_valid) begin
      busy_count_q <= open_fire ? busy_count_q + 1'b1 : busy_count_q - 1'b1;
    end
  end

  // A closed slice can drain while it is closing or still holds a chain
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_drainable
    assign slot_drainable[slot] = (slot_state_q[slot] == SLOT_CLOSING) ||
        (((slot_state_q[slot] == SLOT_COMPLETE) || (slot_state_q[slot] == SLOT_DISPATCHED) ||
          (slot_state_q[slot] == SLOT_RELEASING)) && (slot_chain_mask_q[slot] != '0));
  end

  assign drainable = |slot_drainable;

  // Truncate a slice at open under overload, or when a waiting hit of it was dropped
  assign open_truncated = (adm_st_overload && (next_set_q.policy == POLICY_TRUNCATE)) ||
      next_dropped_q;

  // Drop waiting hits under TRUNCATE while the next slice cannot open. Each reported drop makes
  // the next set reload, so the drop must not wait for it or the receivers overflow at full load.
  // The depth of the next set is out of date in the cycle after an open, a commit or START. An
  // open on its way stops the drops only when its slice is not truncated, because the router may
  // still place hits in it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_stale_q <= 1'b0;
    end else begin
      depth_stale_q <= open_fire || arm_accept_s1 || start_fire;
    end
  end

  assign drop_d = running && adm_st_overload && (cur_set_q.policy == POLICY_TRUNCATE) &&
      (!next_slot_free || (window_full && !depth_stale_q)) &&
      !(open_valid_q && !open_q.truncated);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= drop_d;
    end
  end

  // Keep the latest dropped hit time. Every slice that opens at or before it is truncated.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_seen_q <= 1'b0;
      drop_last_q <= '0;
    end else if (start_fire) begin
      drop_seen_q <= 1'b0;
    end else if (rtr_st_drop_valid && (!drop_seen_q || (rtr_st_drop_time > drop_last_q))) begin
      drop_seen_q <= 1'b1;
      drop_last_q <= rtr_st_drop_time;
    end
  end

  // Compare with the next start while the next slice is prepared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_dropped_q <= 1'b0;
    end else if (next_load) begin
      next_dropped_q <= drop_seen_q && (next_start_q <= drop_last_q);
    end
  end

  // Keep overload set while the next slice starts at or before a dropped hit
  assign st_adm_drop_ahead = next_dropped_q;

  // Triggered hold, matcher lookups and lane views
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_view
    assign slot_start[slot] = slot_info_q[slot].start;
    assign slot_epoch[slot] = slot_info_q[slot].epoch;
    assign slot_set[slot] = slot_info_q[slot].set;
    assign slot_complete[slot] = (slot_state_q[slot] == SLOT_COMPLETE) ||
        (slot_state_q[slot] == SLOT_DISPATCHED);
  end

  bw_slice_table_events u_events (
      .clk(clk),
      .rst_n(rst_n),
      .slot_start(slot_start),
      .slot_epoch(slot_epoch),
      .slot_set(slot_set),
      .slot_chain_mask(slot_chain_mask_q),
      .slot_dead_mask(slot_dead_mask_q),
      .slot_flags(slot_flags_q),
      .slot_complete(slot_complete),
      .slot_busy(slot_busy),
      .st_started(started_q),
      .st_running(running),
      .st_next_id(next_id_q),
      .st_keep_id(release_id_q),
      .st_cur_mode(cur_set_q.mode),
      .st_armed(armed_q),
      .st_armed_mode(armed_set_q.mode),
      .st_open_fire(open_fire),
      .st_open_slot(next_slot),
      .st_open_mode(next_set_q.mode),
      .st_open_before(next_set_q.trigger_before),
      .st_arm_accept(arm_accept_s1),
      .st_arm_mode(arm_s1.set.mode),
      .st_arm_before(arm_s1.set.trigger_before),
      .st_rel_load(rel_load),
      .trig_st_floor(trig_st_floor),
      .ev_st_hold_done(hold_done),
      .trig_st_look_id(trig_st_look_id),
      .st_trig_look(st_trig_look),
      .fmt_st_view_slot(fmt_st_view_slot),
      .st_fmt_view(st_fmt_view),
      .st_cfg_trig_busy(st_cfg_trig_busy)
  );

  assign st_trig_start = start_fire;
  assign st_trig_running = running;
  assign st_trig_keep_id = release_id_q;
  assign st_trig_ev_ready = event_load;

  // Lane completions, latency and emitted epoch
  assign st_lat_pick_start = slot_info_q[lat_st_pick_slot].start[LatencyW-1:0];
  assign st_lat_pick_ticks = slot_info_q[lat_st_pick_slot].set.slice_ticks;
  assign st_lat_pick_epoch = slot_info_q[lat_st_pick_slot].epoch;

  bw_slice_table_latency #(
      .LatencyW(LatencyW)
  ) u_latency (
      .clk(clk),
      .rst_n(rst_n),
      .st_lat_run_start(start_fire),
      .st_lat_local_time(tbase_st_local_time[LatencyW-1:0]),
      .fmt_st_done_valid(fmt_st_done_valid),
      .fmt_st_done(fmt_st_done),
      .lat_st_pick_slot(lat_st_pick_slot),
      .st_lat_pick_start(st_lat_pick_start),
      .st_lat_pick_ticks(st_lat_pick_ticks),
      .st_lat_pick_epoch(st_lat_pick_epoch),
      .lat_st_pending_slots(lat_st_pending_slots),
      .lat_st_emitted_epoch(lat_st_emitted_epoch),
      .st_mon_latency_valid(st_mon_latency_valid),
      .st_mon_latency_ticks(st_mon_latency_ticks)
  );

  // Latency needs only the low bits of local time
  assign unused_local_time_high = ^tbase_st_local_time[TimeW-1:LatencyW];

  // Outputs
  assign st_cfg_arm_done = arm_done_q;
  assign st_cfg_arm_accepted = arm_accepted_q;
  assign st_cfg_arm_reason = arm_reason_q;

  assign st_cfg_status.running = running;
  assign st_cfg_status.drained = drained_q;
  assign st_cfg_status.newest_slice_id = newest_id_q;
  assign st_cfg_status.opened_epoch = cur_epoch_q;
  assign st_cfg_status.emitted_epoch = lat_st_emitted_epoch;
  assign st_cfg_status.open_count = open_count_q;

  assign st_rtr_open_valid = open_valid_q;
  assign st_rtr_open = open_q;
  assign st_rtr_close_valid = close_valid_q;
  assign st_rtr_close_slot = close_slot_q;
  assign st_rtr_next_mask = next_set_q.link_mask;
  assign st_rtr_started = started_q;
  assign st_rtr_running = running;
  assign st_rtr_run_start_time = run_start_time_q;
  assign st_rtr_window_tag = window_tag_q;

  assign st_wm_run_start = start_fire;
  assign st_wm_running = running;
  assign st_wm_oldest_valid = unclosed;
  assign st_wm_oldest.slice_id = oldest_id_q;
  assign st_wm_oldest.start = slot_info_q[oldest_slot].start;
  assign st_wm_oldest.ticks = slot_info_q[oldest_slot].set.slice_ticks;
  assign st_wm_oldest.link_mask = slot_info_q[oldest_slot].set.link_mask;

  assign st_adm_active = running || stopping;
  assign st_adm_set = cur_set_q;
  assign st_adm_free_slots = slot_count_t'(NumSlots) - busy_count_q;
  assign st_adm_drainable = drainable;
  assign st_adm_truncated = (open_fire && open_truncated) ||
      (pa_st_trunc_valid && !slot_flags_q[pa_st_trunc_slot].truncated);
  assign st_adm_forced = close_fire && close_by_force;
  assign st_rtr_drop_waiting = drop_q;

  assign st_bm_rel_valid = rel_valid_q;
  assign st_bm_rel = rel_q;

  assign st_us_rec_valid = rec_valid_q;
  assign st_us_rec = rec_q;

endmodule
