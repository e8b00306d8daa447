// Slice table unit test

`timescale 1ns / 1ps

module tb_slice_table;
  import bw_pkg::*;

  localparam real ClockPeriod = 1.667;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned NoStop = 32'hFFFF_FFFF;
  localparam int unsigned MaxLag = 4;
  localparam int unsigned OpenPatience = 24;
  localparam int unsigned SlidePatience = 40;
  localparam int unsigned CyclesPerPage = 30;
  localparam int unsigned ForecastLag = 8;

  // Close reason expected by the model
  typedef enum logic [2:0] {
    CLOSE_NONE      = 3'd0,
    CLOSE_DEPTH     = 3'd1,
    CLOSE_STOP      = 3'd2,
    CLOSE_EITHER    = 3'd3,
    CLOSE_WATERMARK = 3'd4
  } close_reason_e;

  // What the model knows of one slice
  typedef struct packed {
    slot_t slot;
    tick_time_t start;
    epoch_t epoch;
    cfg_set_t set;
    link_mask_t chain_mask;
    link_mask_t poison_mask;
    link_mask_t dead_mask;
    logic truncated;
    close_reason_e reason;
    logic closed;
    logic flushed;
    logic dispatched;
    logic done;
    logic released;
    logic freed;
    link_mask_t final_mask;
    logic [15:0] pages_now;
    logic [15:0] pages_prev1;
    logic [15:0] pages_prev2;
    logic close_offered;
    logic early_presented;
    logic early_taken;
    logic early_truncated;
    link_mask_t early_dead_mask;
    logic done_event;
    logic [31:0] flush_edge;
    logic [31:0] trunc_edge;
  } slice_model_t;

  typedef struct packed {
    slice_id_t target;
    cfg_set_t set;
    logic running;
  } arm_model_t;

  typedef struct packed {
    slice_id_t slice_id;
    slot_t slot;
    int unsigned wait_cycles;
    int unsigned reports;
  } finalize_t;

  typedef struct packed {
    slice_id_t slice_id;
    slot_t slot;
    int unsigned due;
  } pending_t;

  // Clock, reset and local time
  logic clk;
  logic rst_n;
  logic [ResetStages-1:0] core_reset_stage;
  logic core_rst_n;
  tick_time_t tbase_st_local_time;
  int unsigned tick_phase;
  int unsigned edge_count;

  // Device ports
  logic cfg_st_start;
  run_start_t cfg_st_run;
  cfg_set_t cfg_st_set;
  logic cfg_st_stop;
  logic cfg_st_arm_valid;
  arm_req_t cfg_st_arm;
  logic st_cfg_arm_done;
  logic st_cfg_arm_accepted;
  reason_e st_cfg_arm_reason;
  st_status_t st_cfg_status;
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
  logic rtr_st_depth_hold;
  window_tag_t rtr_st_beyond_tag;
  logic st_wm_run_start;
  logic st_wm_running;
  logic st_wm_oldest_valid;
  wm_slice_t st_wm_oldest;
  logic wm_st_close_valid;
  slice_id_t wm_st_close_id;
  link_mask_t wm_st_dead_mask;
  logic pa_st_chain_valid;
  slot_t pa_st_chain_slot;
  link_t pa_st_chain_link;
  logic pa_st_trunc_valid;
  slot_t pa_st_trunc_slot;
  logic adm_st_overload = 1'b0;
  logic adm_st_force = 1'b0;
  logic st_adm_active;
  cfg_set_t st_adm_set;
  link_mask_t st_rtr_armed_mask;
  slot_count_t st_adm_free_slots;
  logic st_adm_drainable;
  logic st_adm_truncated;
  logic st_adm_forced;
  logic st_rtr_drop_waiting;
  logic rtr_st_drop_busy = 1'b0;
  logic rtr_st_drop_valid = 1'b0;
  tick_time_t rtr_st_drop_time = '0;
  logic bm_st_flush_valid;
  slot_t bm_st_flush_slot;
  logic st_bm_rel_valid;
  release_req_t st_bm_rel;
  logic bm_st_rel_ready;
  logic bm_st_rel_done_valid;
  slot_t bm_st_rel_done_slot;
  logic st_us_rec_valid;
  rec_t st_us_rec;
  logic us_st_rec_ready;
  logic [NumUplinks-1:0] fmt_st_done_valid;
  lane_done_t [NumUplinks-1:0] fmt_st_done;
  logic st_mon_latency_valid;
  logic [31:0] st_mon_latency_ticks;
  logic st_trig_start;
  logic st_trig_running;
  slice_id_t st_trig_keep_id;
  slice_id_t trig_st_look_id;
  trig_look_t st_trig_look;
  logic trig_st_ev_valid;
  rec_t trig_st_ev;
  logic st_trig_ev_ready;
  tick_time_t trig_st_floor;
  logic st_cfg_trig_busy;
  slot_t [NumUplinks-1:0] fmt_st_view_slot;
  slot_view_t [NumUplinks-1:0] st_fmt_view;
  slot_t [NumUplinks-1:0] view_slot_last;
  int unsigned views_checked;

  // Traffic settings
  int unsigned open_ready_percent;
  int unsigned close_ready_percent;
  int unsigned release_ready_percent;
  int unsigned record_ready_percent;
  int unsigned chain_percent;
  int unsigned trunc_permille;
  int unsigned poison_percent;
  int unsigned router_lag;
  int unsigned stale_percent;
  int unsigned watermark_percent;
  int unsigned flush_delay_max;
  int unsigned release_delay_max;
  int unsigned lane_min_cycles;
  int unsigned lane_max_cycles;
  bit lane_align;
  bit record_stall;

  // Run model
  slice_model_t slices[slice_id_t];
  bit model_started;
  bit model_running;
  slice_id_t model_first_id;
  slice_id_t model_next_open_id;
  slice_id_t model_next_dispatch_id;
  slice_id_t model_next_release_id;
  tick_time_t model_next_start;
  tick_time_t model_run_start;
  cfg_set_t model_set;
  epoch_t model_epoch;
  epoch_t model_emitted_epoch;
  // An armed commit stays here until its target's open is taken by the router
  arm_model_t armed_queue[$];
  int unsigned model_stop_edge;
  bit [NumSlots-1:0] model_slot_busy;
  bit [NumSlots-1:0] model_slot_triggered;
  slice_id_t model_slot_id[NumSlots];
  arm_model_t arm_queue[$];

  // Router, page assembly, buffer and lane models
  slice_id_t window[$];
  bit item_valid;
  tick_time_t item_time;
  link_t item_link;
  bit item_beyond_now;
  bit item_beyond_last;
  bit item_far_now;
  bit item_waiting_last;
  logic [MaxLag-1:0] beyond_pipe;
  logic [MaxLag-1:0] far_pipe;

  // Router close gate, asked for by a test, and its values two and three cycles back
  bit depth_hold_asked;
  logic [1:0] depth_hold_history;
  int unsigned held_depth_cycles;
  window_tag_t beyond_tag_pipe[MaxLag];
  bit watermark_valid_last;
  slice_id_t watermark_id_last;
  link_mask_t dead_mask_last;
  bit open_valid_last;
  bit close_valid_last;
  int unsigned open_rise_edge;
  finalize_t finalize_queue[$];
  pending_t flush_queue[$];
  pending_t release_list[$];
  bit [NumUplinks-1:0] lane_busy;
  slice_id_t lane_slice[NumUplinks];
  int unsigned lane_finish[NumUplinks];
  slice_id_t done_slice[NumUplinks];
  logic [31:0] latency_expected[$];
  int unsigned open_starve;
  int unsigned slide_starve;
  int unsigned settle_count;

  // Early dispatch models: page and final reports, the tracker's forecast and the done events
  int unsigned page_percent;
  int unsigned final_percent;
  int unsigned forecast_percent;
  int unsigned forecast_spread;
  bit forecast_hold;
  bit forecast_model;
  forecast_t forecast_value;
  bit rec_valid_last;
  slice_id_t present_next_id;
  int unsigned last_load_edge;
  bit early_expected_last;
  slice_id_t early_expected_id;
  link_mask_t dead_prev;
  bit cand_hist_valid[ForecastLag];
  slice_id_t cand_hist_id[ForecastLag];
  pending_t done_due[$];
  bit [NumUplinks-1:0] lane_wait_done;
  bit [NumUplinks-1:0] beat_pending;
  bit [NumUplinks-1:0] beat_wait;
  int unsigned beat_due[NumUplinks];
  int unsigned late_beats;
  int unsigned early_records;
  int unsigned early_converted;
  int unsigned done_events;
  int unsigned early_expected_count;
  int unsigned cand_checked;
  int unsigned early_loads;

  // START taken at one edge acts at the next
  bit start_pending;
  run_start_t start_pending_run;
  cfg_set_t start_pending_set;

  // Triggered slices in the table, and how long the trigger-latency guard has had a reason
  bit trig_slices_now;
  bit [NumSlots-1:0] slot_busy_now;
  int unsigned early_newer_triggered;
  int unsigned early_older_blocked;
  int unsigned trig_quiet_cycles;
  int unsigned trig_held_cycles;

  // Results
  int unsigned errors;
  int unsigned checks;
  int unsigned arm_done_count;
  bit last_arm_accepted;
  reason_e last_arm_reason;
  int unsigned records_seen;
  int unsigned releases_seen;
  int unsigned depth_closes;
  int unsigned stop_closes;
  int unsigned watermark_closes;
  int unsigned stale_requests;
  int unsigned multi_done_cycles;
  int unsigned same_cycle_refusals;
  int unsigned stop_cycle_opens;
  string test_name;

  // Leave the triggered path idle. The release floor is lowered only to keep triggered slices.
  assign trig_st_look_id = '0;
  assign trig_st_ev_valid = 1'b0;
  assign trig_st_ev = '0;

  `include "bw_slice_table_instance.svh"

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  // Reporting
  function automatic void fail(string message);
    errors++;
    $error("%s: %s (edge %0d)", test_name, message, edge_count);
  endfunction

  function automatic void expect_equal(string what, longint unsigned actual,
                                       longint unsigned expected);
    checks++;
    if (actual != expected) begin
      fail($sformatf("%s is 0x%0h, expected 0x%0h", what, actual, expected));
    end
  endfunction

  // Serial-number order of slice IDs
  function automatic bit id_before(slice_id_t a, slice_id_t b);
    slice_id_t distance;
    distance = a - b;
    return distance[SliceIdW-1];
  endfunction

  function automatic bit epoch_before(epoch_t a, epoch_t b);
    epoch_t distance;
    distance = a - b;
    return distance[EpochW-1];
  endfunction

  function automatic tick_time_t slice_end(slice_id_t id);
    return slices[id].start + tick_time_t'(slices[id].set.slice_ticks);
  endfunction

  // Set the next slice will open with, from the model's own view
  function automatic bit next_is_armed();
    return armed_queue.size() != 0 && armed_queue[0].target == model_next_open_id;
  endfunction

  function automatic cfg_set_t predicted_next_set();
    if (next_is_armed()) return armed_queue[0].set;
    return model_set;
  endfunction

  function automatic tick_time_t window_newest_end();
    if (window.size() == 0) return model_next_start;
    return slice_end(window[$]);
  endfunction

  // The router also reports an item at least FarSlices lengths of the newest slice beyond the
  // window. It is sent whatever the commit state, so the table must refuse it where the slices
  // that open next may be longer.
  function automatic bit far_beyond(tick_time_t time_value);
    if (window.size() == 0) return 1'b0;
    return time_value >= window_newest_end() +
        tick_time_t'(FarSlices * slices[window[$]].set.slice_ticks);
  endfunction

  // An arm target counts as opened once its open is offered to the router
  function automatic bit target_opened(slice_id_t target);
    if (!model_started) return 1'b0;
    if (id_before(target, model_next_open_id)) return 1'b1;
    return st_rtr_open_valid && (st_rtr_open.slice_id == target);
  endfunction

  function automatic link_t pick_link(link_mask_t mask);
    int unsigned count;
    int unsigned choice;
    count  = $countones(mask);
    choice = $urandom_range(0, count - 1);
    for (int link = 0; link < NumLinks; link++) begin
      if (mask[link]) begin
        if (choice == 0) return link_t'(link);
        choice--;
      end
    end
    return '0;
  endfunction

  function automatic cfg_set_t make_set(int unsigned ticks, int unsigned depth, link_mask_t mask,
                                        int unsigned uplinks);
    cfg_set_t set;
    set = '0;
    set.slice_ticks = slice_ticks_t'(ticks);
    set.depth = depth_t'(depth);
    set.link_mask = mask;
    set.mode = MODE_STREAMING;
    set.trigger_before = trigger_ticks_t'($urandom);
    set.trigger_after = trigger_ticks_t'($urandom);
    set.uplinks = 3'(uplinks);
    set.policy = policy_e'($urandom_range(0, 1));
    set.high = page_count_t'(6144);
    set.low = page_count_t'(4096);
    return set;
  endfunction

  function automatic cfg_set_t random_set();
    int unsigned ticks;
    link_mask_t  mask;
    ticks = ($urandom_range(0, 3) == 0) ? $urandom_range(MinSliceTicks, MaxSliceTicks) :
        $urandom_range(MinSliceTicks, 300);
    do mask = link_mask_t'($urandom); while (mask == '0);
    return make_set(ticks, $urandom_range(1, MaxDepth), mask, ($urandom_range(0, 1) == 0) ? 2 : 4);
  endfunction

  function automatic void reset_models();
    slices.delete();
    start_pending = 1'b0;
    model_started = 1'b0;
    model_running = 1'b0;
    model_first_id = '0;
    model_next_open_id = '0;
    model_next_dispatch_id = '0;
    model_next_release_id = '0;
    model_next_start = '0;
    model_run_start = '0;
    model_set = '0;
    model_epoch = '0;
    model_emitted_epoch = '0;
    armed_queue.delete();
    model_stop_edge = NoStop;
    model_slot_busy = '0;
    model_slot_triggered = '0;
    foreach (model_slot_id[slot]) model_slot_id[slot] = '0;
    trig_slices_now = 1'b0;
    slot_busy_now = '0;
    trig_quiet_cycles = 0;
    trig_held_cycles = 0;
    arm_queue.delete();
    window.delete();
    item_valid = 1'b0;
    item_beyond_last = 1'b0;
    item_waiting_last = 1'b0;
    beyond_pipe = '0;
    far_pipe = '0;
    depth_hold_history = '0;
    item_far_now = 1'b0;
    foreach (beyond_tag_pipe[stage]) beyond_tag_pipe[stage] = '0;
    watermark_valid_last = 1'b0;
    watermark_id_last = '0;
    dead_mask_last = '0;
    open_valid_last = 1'b0;
    close_valid_last = 1'b0;
    finalize_queue.delete();
    flush_queue.delete();
    release_list.delete();
    lane_busy = '0;
    latency_expected.delete();
    open_starve = 0;
    slide_starve = 0;
    settle_count = 0;
    rec_valid_last = 1'b0;
    present_next_id = '0;
    last_load_edge = 0;
    early_expected_last = 1'b0;
    early_expected_id = '0;
    dead_prev = '0;
    foreach (cand_hist_valid[lag]) begin
      cand_hist_valid[lag] = 1'b0;
      cand_hist_id[lag] = '0;
    end
    done_due.delete();
    lane_wait_done = '0;
    beat_pending = '0;
    beat_wait = '0;
  endfunction

  function automatic void drive_idle();
    rtr_st_open_ready <= 1'b0;
    rtr_st_close_ready <= 1'b0;
    rtr_st_beyond <= 1'b0;
    rtr_st_far <= 1'b0;
    rtr_st_depth_hold <= 1'b0;
    rtr_st_beyond_tag <= '0;
    wm_st_close_valid <= 1'b0;
    wm_st_close_id <= '0;
    wm_st_dead_mask <= '0;
    pa_st_chain_valid <= 1'b0;
    pa_st_chain_slot <= '0;
    pa_st_chain_link <= '0;
    pa_st_trunc_valid <= 1'b0;
    pa_st_trunc_slot <= '0;
    bm_st_flush_valid <= 1'b0;
    bm_st_flush_slot <= '0;
    bm_st_rel_ready <= 1'b0;
    bm_st_rel_done_valid <= 1'b0;
    bm_st_rel_done_slot <= '0;
    us_st_rec_ready <= 1'b0;
    lane_offer <= '0;
    fmt_st_done_valid <= '0;
    fmt_st_done <= '0;
    pa_st_page_valid <= '0;
    pa_st_page_slot <= '0;
    bm_chain_final_valid <= 1'b0;
    bm_chain_final <= '0;
    wm_st_forecast_valid <= 1'b0;
    wm_st_forecast_id <= '0;
    wm_st_forecast <= '0;
  endfunction

  // Run control as the device samples it. The device registers START with its run values and
  // acts on it at the next edge.
  function automatic void observe_run_control();
    if (start_pending) begin
      start_pending = 1'b0;
      foreach (model_slot_busy[slot]) begin
        if (model_slot_busy[slot]) fail("run started while a slot is still in use");
      end
      slices.delete();
      window.delete();
      model_started = 1'b1;
      model_running = 1'b1;
      model_first_id = start_pending_run.first_slice_id;
      model_next_open_id = start_pending_run.first_slice_id;
      model_next_dispatch_id = start_pending_run.first_slice_id;
      model_next_release_id = start_pending_run.first_slice_id;
      present_next_id = start_pending_run.first_slice_id;
      last_load_edge = 0;
      model_next_start = start_pending_run.start_time;
      model_run_start = start_pending_run.start_time;
      model_set = start_pending_set;
      model_epoch = '0;
      model_emitted_epoch = '0;
      armed_queue.delete();
      model_stop_edge = NoStop;
      settle_count = 0;
    end else if (cfg_st_start && !model_running &&
                 !(model_started && model_stop_edge != NoStop && !st_cfg_status.drained)) begin
      start_pending = 1'b1;
      start_pending_run = cfg_st_run;
      start_pending_set = cfg_st_set;
    end else if (cfg_st_stop && model_running) begin
      model_running = 1'b0;
      model_stop_edge = edge_count;
    end else if (model_stop_edge != NoStop && edge_count == model_stop_edge + 1) begin
      // Drop an armed commit one edge after the stop, because a target that opens in the stop
      // cycle still opens with the new set and shows on the open port only now
      if (armed_queue.size() != 0 && !target_opened(armed_queue[$].target)) begin
        void'(armed_queue.pop_back());
      end else if (armed_queue.size() != 0 && st_rtr_open_valid && !open_valid_last &&
                   st_rtr_open.slice_id == armed_queue[$].target) begin
        stop_cycle_opens++;
      end
    end
    if (cfg_st_arm_valid) begin
      arm_queue.push_back('{target: cfg_st_arm.target, set: cfg_st_arm.set,
                          running: model_running});
    end
  endfunction

  // Arm answers in the order of the reason codes
  function automatic void check_arm_done();
    arm_model_t request;
    reason_e expected;
    if (!st_cfg_arm_done) return;
    if (arm_queue.size() == 0) begin
      fail("arm answer without a request");
      return;
    end
    request = arm_queue.pop_front();
    if (target_opened(request.target)) expected = REASON_TARGET_OPENED;
    else if (armed_queue.size() != 0 && !target_opened(armed_queue[$].target)) begin
      expected = REASON_ARMED;
    end else if (!request.running) expected = REASON_NOT_RUNNING;
    else expected = REASON_NONE;
    if (expected == REASON_TARGET_OPENED && st_rtr_open_valid && !open_valid_last &&
        st_rtr_open.slice_id == request.target) begin
      same_cycle_refusals++;
    end
    expect_equal("arm reason", st_cfg_arm_reason, expected);
    expect_equal("arm accepted", st_cfg_arm_accepted, expected == REASON_NONE);
    if (st_cfg_arm_accepted && expected == REASON_NONE && model_running) begin
      armed_queue.push_back(request);
    end
    last_arm_accepted = st_cfg_arm_accepted;
    last_arm_reason   = st_cfg_arm_reason;
    arm_done_count++;
    settle_count = 0;
  endfunction

  // Opens: ID order, start, parameter set, depth and slot
  function automatic void check_open();
    slice_id_t id;
    cfg_set_t set;
    epoch_t epoch;
    slice_model_t slice;
    if (st_rtr_open_valid && !open_valid_last) begin
      open_rise_edge = edge_count;
      settle_count   = 0;
      checks++;
      if (model_stop_edge != NoStop && edge_count > model_stop_edge + 2) begin
        fail("slice opened after the run stop");
      end
    end
    open_valid_last = st_rtr_open_valid;
    if (!(st_rtr_open_valid && rtr_st_open_ready)) return;
    id = model_next_open_id;
    set = predicted_next_set();
    epoch = model_epoch + (next_is_armed() ? 1 : 0);
    expect_equal("open slice ID", st_rtr_open.slice_id, id);
    expect_equal("open slot", st_rtr_open.slot, id[SlotW-1:0]);
    expect_equal("open start", st_rtr_open.start, model_next_start);
    expect_equal("open ticks", st_rtr_open.ticks, set.slice_ticks);
    expect_equal("open link mask", st_rtr_open.link_mask, set.link_mask);
    expect_equal("open truncated", st_rtr_open.truncated, 0);
    checks++;
    if (window.size() >= set.depth) begin
      fail($sformatf("slice %0h opened with %0d open and depth %0d", id, window.size(), set.depth));
    end
    checks++;
    if (model_slot_busy[id[SlotW-1:0]]) begin
      fail($sformatf("slice %0h opened in slot %0d before its release was done", id, id[SlotW-1:0]
           ));
    end
    slice = '0;
    slice.flush_edge = 32'hFFFF_FFFF;
    slice.trunc_edge = 32'hFFFF_FFFF;
    slice.slot = id[SlotW-1:0];
    slice.start = model_next_start;
    slice.epoch = epoch;
    slice.set = set;
    slices[id] = slice;
    model_slot_busy[id[SlotW-1:0]] = 1'b1;
    model_slot_triggered[id[SlotW-1:0]] = set.mode == MODE_TRIGGERED;
    model_slot_id[id[SlotW-1:0]] = id;
    if (next_is_armed()) void'(armed_queue.pop_front());
    model_set = set;
    model_epoch = epoch;
    model_next_start = model_next_start + tick_time_t'(set.slice_ticks);
    model_next_open_id = id + 1;
    window.push_back(id);
  endfunction

  // Closes: oldest only, and by depth only when an item waits beyond a full window
  function automatic void check_close();
    slice_id_t id;
    close_reason_e reason;
    if (st_rtr_close_valid && !close_valid_last) begin
      settle_count = 0;
      if (window.size() == 0) begin
        fail("close offered with no open slice");
      end else begin
        id = window[0];
        if (watermark_valid_last && watermark_id_last == id &&
            (model_stop_edge == NoStop || edge_count + 1 < model_stop_edge)) begin
          reason = CLOSE_WATERMARK;
          watermark_closes++;
        end else if (model_stop_edge == NoStop || edge_count + 1 < model_stop_edge) begin
          reason = CLOSE_DEPTH;
        end else if (edge_count > model_stop_edge + 2) begin
          reason = CLOSE_STOP;
        end else begin
          reason = CLOSE_EITHER;
        end
        if (reason == CLOSE_DEPTH) begin
          checks++;
          if (!(item_waiting_last && item_beyond_last)) begin
            fail($sformatf("slice %0h closed by depth with no item beyond the window", id));
          end
          checks++;
          if (depth_hold_history[1]) begin
            fail($sformatf("slice %0h closed by depth in the cycle after the close gate", id));
          end
          checks++;
          if (window.size() < predicted_next_set().depth) begin
            fail($sformatf(
                 "slice %0h closed by depth with %0d open and depth %0d",
                 id,
                 window.size(),
                 predicted_next_set().depth
                 ));
          end
          depth_closes++;
        end else if (reason == CLOSE_STOP) begin
          stop_closes++;
        end
        slices[id].reason = reason;
        slices[id].close_offered = 1'b1;
        slices[id].dead_mask = dead_mask_last & slices[id].set.link_mask;
      end
    end
    close_valid_last = st_rtr_close_valid;
    if (!(st_rtr_close_valid && rtr_st_close_ready)) return;
    if (window.size() == 0) return;
    id = window.pop_front();
    expect_equal("close slot", st_rtr_close_slot, slices[id].slot);
    slices[id].closed = 1'b1;
    finalize_queue.push_back('{slice_id: id, slot: slices[id].slot,
                             wait_cycles: $urandom_range(0, 6), reports: $urandom_range(0, 3)});
  endfunction

  // Triggered slices get no slice record. The table passes over each once it is complete.
  function automatic void skip_triggered();
    slice_id_t id;
    id = model_next_dispatch_id;
    while (slices.exists(
        id
    ) && slices[id].set.mode == MODE_TRIGGERED && slices[id].flushed) begin
      slices[id].dispatched = 1'b1;
      slices[id].done = 1'b1;
      if (present_next_id == id) present_next_id++;
      id++;
    end
    model_next_dispatch_id = id;
  endfunction

  // Records: order, fields and flags
  function automatic void check_record();
    slice_id_t id;
    slice_model_t slice;
    rec_flags_t flags;
    int unsigned lane;
    if (!(st_us_rec_valid && us_st_rec_ready)) return;
    id = model_next_dispatch_id;
    records_seen++;
    expect_equal("record slice ID", st_us_rec.slice_id, id);
    if (!slices.exists(id)) begin
      fail($sformatf("record for slice %0h that never opened", id));
      return;
    end
    slice = slices[id];
    if (st_us_rec.early) begin
      check_early_record(id);
      return;
    end
    if (slice.early_presented) early_converted++;
    expect_equal("record early", st_us_rec.early, 0);
    checks++;
    if (!slice.flushed) fail($sformatf("slice %0h dispatched before its flush", id));
    expect_equal("record slot", st_us_rec.slot, slice.slot);
    expect_equal("record epoch", st_us_rec.epoch, slice.epoch);
    expect_equal("record start", st_us_rec.start, slice.start);
    expect_equal("record ticks", st_us_rec.ticks, slice.set.slice_ticks);
    expect_equal("record mode", st_us_rec.mode, slice.set.mode);
    expect_equal("record uplinks", st_us_rec.uplinks, slice.set.uplinks);
    expect_equal("record link mask", st_us_rec.link_mask, slice.set.link_mask);
    expect_equal("record chain mask", st_us_rec.chain_mask, slice.chain_mask);
    expect_equal("record dead mask", st_us_rec.dead_mask, slice.dead_mask);
    flags = st_us_rec.flags;
    expect_equal("record truncated flag", flags.truncated, slice.truncated);
    expect_equal("record unused flags", {
                 flags.ecc_uncorrectable,
                 flags.ecc_corrected,
                 flags.trigger_overflow,
                 flags.clipped,
                 flags.forced
                 }, 0);
    unique case (slice.reason)
      CLOSE_DEPTH:
      expect_equal("record close flags", {flags.closed_by_depth, flags.run_stop}, 2'b10);
      CLOSE_STOP:
      expect_equal("record close flags", {flags.closed_by_depth, flags.run_stop}, 2'b01);
      CLOSE_WATERMARK:
      expect_equal("record close flags", {flags.closed_by_depth, flags.run_stop}, 2'b00);
      default: begin
        checks++;
        if (flags.closed_by_depth && flags.run_stop) fail("record has two close flags");
      end
    endcase
    slices[id].dispatched  = 1'b1;
    model_next_dispatch_id = id + 1;

    // Hand the record to the lane offered with the ready
    lane = taken_lane();
    lane_busy[lane]   = 1'b1;
    lane_slice[lane]  = id;
    lane_finish[lane] = edge_count + $urandom_range(lane_min_cycles, lane_max_cycles);
    if (lane_align) lane_finish[lane] = (lane_finish[lane] | 15) + 1;
  endfunction

  // An early record carries the chains final before the handover, the links dead and the flags
  // known at its load, and no close flag. Its lane waits for the done event.
  function automatic void check_early_record(slice_id_t id);
    slice_model_t slice;
    int unsigned  lane;
    slice = slices[id];
    early_records++;
    checks++;
    if (!slice.early_presented)
      fail($sformatf("slice %0h handed over early but not loaded early", id));
    checks++;
    if (slice.flushed && slice.flush_edge != edge_count) begin
      fail($sformatf("slice %0h handed over early after it completed", id));
    end
    expect_equal("early record slot", st_us_rec.slot, slice.slot);
    expect_equal("early record epoch", st_us_rec.epoch, slice.epoch);
    expect_equal("early record start", st_us_rec.start, slice.start);
    expect_equal("early record ticks", st_us_rec.ticks, slice.set.slice_ticks);
    expect_equal("early record mode", st_us_rec.mode, MODE_STREAMING);
    expect_equal("early record uplinks", st_us_rec.uplinks, slice.set.uplinks);
    expect_equal("early record link mask", st_us_rec.link_mask, slice.set.link_mask);
    expect_equal("early record chain mask", st_us_rec.chain_mask, slice.final_mask);
    expect_equal("early record dead mask", st_us_rec.dead_mask, slice.early_dead_mask);
    expect_equal("early record flags", st_us_rec.flags, {7'b0, slice.early_truncated});
    slices[id].dispatched  = 1'b1;
    slices[id].early_taken = 1'b1;
    model_next_dispatch_id = id + 1;
    if (slice.flushed) begin
      done_due.push_back('{slice_id: id, slot: slice.slot, due: edge_count + 1});
    end

    lane = taken_lane();
    lane_busy[lane] = 1'b1;
    lane_slice[lane] = id;
    lane_wait_done[lane] = 1'b1;
    lane_finish[lane] = NoStop;
  endfunction

  // Early loads: a record loaded in the last cycle is early exactly when the rule held then
  function automatic void check_early_load();
    slice_id_t id;
    bit offered_now;
    if (early_expected_last) begin
      id = early_expected_id;
      offered_now = st_rtr_close_valid && !close_valid_last && window.size() != 0 &&
          window[0] == id;
      checks++;
      if (!(st_us_rec_valid && !rec_valid_last && st_us_rec.slice_id == id && st_us_rec.early) &&
          !offered_now) begin
        fail($sformatf("slice %0h met the early rule but was not dispatched early", id));
      end
    end
    if (st_us_rec_valid && !rec_valid_last) begin
      id = st_us_rec.slice_id;
      last_load_edge = edge_count - 1;
      present_next_id = id + 1;
      if (st_us_rec.early) begin
        early_loads++;
        checks++;
        if (!(early_expected_last && early_expected_id == id)) begin
          fail($sformatf("slice %0h dispatched early against the rule", id));
        end
        if (slices.exists(id)) begin
          slices[id].early_presented = 1'b1;
          slices[id].early_dead_mask = dead_prev & slices[id].set.link_mask;
          slices[id].early_truncated = slices[id].trunc_edge < edge_count - 1;
        end
      end
    end
    rec_valid_last = st_us_rec_valid;
  endfunction

  // The rule in this cycle: the next slice in dispatch order is open, streaming, the run runs,
  // no slice of a triggered epoch older than it is in the table, the record register is free,
  // and the forecast for it is within 30 cycles a page. The pages and the pointer are taken two
  // cycles back, as the table's emission-time stages do.
  function automatic void predict_early(bit running_now);
    slice_id_t id;
    bit expected;
    bit older_triggered;
    bit newer_triggered;
    id = present_next_id;
    older_triggered = 1'b0;
    newer_triggered = 1'b0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (slot_busy_now[slot] && model_slot_triggered[slot]) begin
        if (id_before(model_slot_id[slot], id)) older_triggered = 1'b1;
        else newer_triggered = 1'b1;
      end
    end
    expected = running_now && !st_us_rec_valid && (edge_count - last_load_edge > 2) &&
        slices.exists(id) && !st_rtr_open_valid && wm_st_forecast_valid && wm_st_forecast_id == id;
    if (expected) begin
      expected = !slices[id].close_offered && !slices[id].closed &&
          slices[id].set.mode == MODE_STREAMING &&
          32'(wm_st_forecast) <= CyclesPerPage * 32'(slices[id].pages_prev2);
    end
    if (expected && older_triggered) early_older_blocked++;
    if (expected && !older_triggered && newer_triggered) early_newer_triggered++;
    expected = expected && !older_triggered;
    early_expected_last = expected;
    early_expected_id = id;
    if (expected) early_expected_count++;
  endfunction

  // Done events: one per record handed over early, the cycle after its flush, with the final
  // chain mask, dead mask and flags
  function automatic void check_done();
    if (st_fmt_done_valid) begin
      bit found;
      found = 1'b0;
      foreach (slices[id]) begin
        if (!found && slices[id].slot == st_fmt_done.slot && slices[id].early_taken &&
            !slices[id].done_event) begin
          rec_flags_t flags;
          found = 1'b1;
          done_events++;
          slices[id].done_event = 1'b1;
          expect_equal("done one cycle after the flush", slices[id].flush_edge, edge_count - 1);
          expect_equal("done chain mask", st_fmt_done.chain_mask, slices[id].chain_mask);
          expect_equal("done dead mask", st_fmt_done.dead_mask, slices[id].dead_mask);
          flags = st_fmt_done.flags;
          expect_equal("done truncated flag", flags.truncated, slices[id].truncated);
          unique case (slices[id].reason)
            CLOSE_DEPTH:
            expect_equal("done close flags", {flags.closed_by_depth, flags.run_stop}, 2'b10);
            CLOSE_STOP:
            expect_equal("done close flags", {flags.closed_by_depth, flags.run_stop}, 2'b01);
            CLOSE_WATERMARK:
            expect_equal("done close flags", {flags.closed_by_depth, flags.run_stop}, 2'b00);
            default: begin
              checks++;
              if (flags.closed_by_depth && flags.run_stop) fail("done event has two close flags");
            end
          endcase
          for (int lane = 0; lane < NumUplinks; lane++) begin
            if (lane_busy[lane] && lane_wait_done[lane] && lane_slice[lane] == id) begin
              lane_wait_done[lane] = 1'b0;
              lane_finish[lane] = edge_count + $urandom_range(lane_min_cycles, lane_max_cycles);
            end
          end
        end
      end
      checks++;
      if (!found) fail($sformatf("done event for slot %0d with no early record", st_fmt_done.slot));
    end
    foreach (done_due[i]) begin
      checks++;
      if (done_due[i].due <= edge_count && !slices[done_due[i].slice_id].done_event) begin
        fail($sformatf("no done event for slice %0h after its flush", done_due[i].slice_id));
      end
    end
    done_due = done_due.find(entry) with (entry.due > edge_count);
  endfunction

  // Page and final reports of this cycle, taken after the record checks
  function automatic void observe_reports();
    foreach (window[index]) begin
      slice_id_t id;
      id = window[index];
      slices[id].pages_prev2 = slices[id].pages_prev1;
      slices[id].pages_prev1 = slices[id].pages_now;
      for (int lane = 0; lane < 2; lane++) begin
        if (pa_st_page_valid[lane] && pa_st_page_slot[lane] == slices[id].slot) begin
          slices[id].pages_now++;
        end
      end
    end
    if (bm_chain_final_valid) begin
      foreach (slices[id]) begin
        if (slices[id].slot == bm_chain_final.slot && !slices[id].flushed) begin
          slices[id].final_mask[bm_chain_final.link] = 1'b1;
        end
      end
    end
    if (pa_st_trunc_valid) begin
      foreach (slices[id]) begin
        if (slices[id].slot == pa_st_trunc_slot && !slices[id].flushed &&
            slices[id].trunc_edge == 32'hFFFF_FFFF && !slices[id].freed) begin
          slices[id].trunc_edge = edge_count;
        end
      end
    end
    dead_prev = wm_st_dead_mask;
  endfunction

  // The table shows the next slice in dispatch order to the tracker
  function automatic void check_candidate();
    slice_id_t id;
    if (!st_wm_cand_valid) return;
    id = present_next_id;
    cand_checked++;
    expect_equal("candidate ID", st_wm_cand.slice_id, id);
    if (!slices.exists(id)) begin
      fail($sformatf("candidate %0h never opened", id));
      return;
    end
    expect_equal("candidate start", st_wm_cand.start, slices[id].start);
    expect_equal("candidate ticks", st_wm_cand.ticks, slices[id].set.slice_ticks);
    expect_equal("candidate mask", st_wm_cand.link_mask, slices[id].set.link_mask);
    expect_equal("candidate mode", slices[id].set.mode, MODE_STREAMING);
    checks++;
    if (slices[id].closed) fail($sformatf("closed slice %0h shown as a candidate", id));
    if (!st_rtr_close_valid && window.size() != 0) begin
      expect_equal("candidate older slices", st_wm_cand.older, id - window[0]);
    end
    if (!st_rtr_open_valid) begin
      expect_equal("candidate newest end", st_wm_cand.newest_end, model_next_start);
    end
  endfunction

  // Releases: ID order, after the lane, with the chain and poison masks
  function automatic void check_release();
    slice_id_t id;
    if (!(st_bm_rel_valid && bm_st_rel_ready)) return;
    id = model_next_release_id;
    releases_seen++;
    if (!slices.exists(id)) begin
      fail($sformatf("release for slice %0h that never opened", id));
      return;
    end
    checks++;
    if (!slices[id].done) fail($sformatf("slice %0h released before its lane finished", id));
    expect_equal("release slot", st_bm_rel.slot, slices[id].slot);
    expect_equal("release chain mask", st_bm_rel.chain_mask, slices[id].chain_mask);
    expect_equal("release poison mask", st_bm_rel.poison_mask, slices[id].poison_mask);
    slices[id].released   = 1'b1;
    model_next_release_id = id + 1;
    release_list.push_back('{slice_id: id, slot: slices[id].slot,
                           due: edge_count + $urandom_range(0, release_delay_max)});
  endfunction

  // Inputs the device samples at this edge
  function automatic void observe_inputs();
    int unsigned dones;
    if (bm_st_flush_valid) begin
      foreach (slices[id]) begin
        if (slices[id].closed && !slices[id].flushed && slices[id].slot == bm_st_flush_slot) begin
          slices[id].flushed = 1'b1;
          slices[id].flush_edge = edge_count;
          if (slices[id].early_taken) begin
            done_due.push_back('{slice_id: id, slot: slices[id].slot, due: edge_count + 1});
          end
          break;
        end
      end
    end
    if (bm_st_rel_done_valid) begin
      model_slot_busy[bm_st_rel_done_slot] = 1'b0;
    end
    dones = 0;
    for (int lane = 0; lane < NumUplinks; lane++) begin
      if (fmt_st_done_valid[lane]) begin
        slice_id_t id;
        id = done_slice[lane];
        dones++;
        slices[id].done = 1'b1;
        slices[id].poison_mask = fmt_st_done[lane].poison_mask;
        beat_wait[lane] = 1'b1;
      end

      // Latency runs to the record's last beat on the uplink, at or after the completion
      if (us_st_last_beat[lane] && beat_wait[lane]) begin
        slice_id_t id;
        logic [31:0] difference;
        id = done_slice[lane];
        difference = tbase_st_local_time[31:0] - 32'(slice_end(id));
        // A record done before its slice ends counts as zero
        latency_expected.push_back(difference[31] ? 32'd0 : difference);
        if (!epoch_before(slices[id].epoch, model_emitted_epoch)) begin
          model_emitted_epoch = slices[id].epoch;
        end
        if (!fmt_st_done_valid[lane]) late_beats++;
        beat_wait[lane] = 1'b0;
        lane_busy[lane] = 1'b0;
      end
    end
    if (dones > 1) multi_done_cycles++;
  endfunction

  function automatic void check_latency();
    int found;
    if (!st_mon_latency_valid) return;
    checks++;
    found = -1;
    foreach (latency_expected[i]) begin
      if (found < 0 && latency_expected[i] == st_mon_latency_ticks) found = i;
    end
    if (found < 0) begin
      fail($sformatf("unexpected latency %0d", st_mon_latency_ticks));
    end else begin
      latency_expected.delete(found);
      if (latency_expected.size() == 0) begin
        expect_equal("emitted epoch", st_cfg_status.emitted_epoch, model_emitted_epoch);
      end
    end
  endfunction

  // Lane views answer last cycle's slot with the slice held there
  function automatic void check_views();
    for (int lane = 0; lane < NumUplinks; lane++) begin
      foreach (slices[id]) begin
        if (slices[id].slot == view_slot_last[lane] && slices[id].flushed && !slices[id].freed) begin
          views_checked++;
          expect_equal("view start", st_fmt_view[lane].start, slices[id].start);
          expect_equal("view ticks", st_fmt_view[lane].ticks, slices[id].set.slice_ticks);
          expect_equal("view mode", st_fmt_view[lane].mode, slices[id].set.mode);
          expect_equal("view chain mask", st_fmt_view[lane].chain_mask, slices[id].chain_mask);
        end
      end
    end
    view_slot_last = fmt_st_view_slot;
    for (int lane = 0; lane < NumUplinks; lane++) begin
      fmt_st_view_slot[lane] <= slot_t'($urandom);
    end
  endfunction

  // The trigger-latency guard rises for a triggered set armed, current or in the table, and
  // falls once none is left. Both are judged a few cycles after the model's view settles.
  function automatic void check_trig_guard();
    bit armed_triggered;
    bit pending_triggered;
    armed_triggered   = 1'b0;
    pending_triggered = 1'b0;
    foreach (armed_queue[index]) begin
      if (armed_queue[index].set.mode == MODE_TRIGGERED) armed_triggered = 1'b1;
    end
    foreach (arm_queue[index]) begin
      if (arm_queue[index].set.mode == MODE_TRIGGERED) pending_triggered = 1'b1;
    end
    if (armed_triggered || trig_slices_now ||
        (model_running && model_set.mode == MODE_TRIGGERED)) begin
      trig_held_cycles++;
    end else begin
      trig_held_cycles = 0;
    end
    if (trig_held_cycles == 0 && !pending_triggered && model_set.mode != MODE_TRIGGERED) begin
      trig_quiet_cycles++;
    end else begin
      trig_quiet_cycles = 0;
    end
    if (trig_held_cycles > 3) expect_equal("trigger-latency guard", st_cfg_trig_busy, 1);
    if (trig_quiet_cycles > 3) expect_equal("trigger-latency guard", st_cfg_trig_busy, 0);
    if (st_trig_ev_ready) expect_equal("event ready with a record waiting", st_us_rec_valid, 0);
    expect_equal("matcher run state", st_trig_running, st_cfg_status.running);
  endfunction

  // Window bookkeeping and liveness
  function automatic void check_window();
    cfg_set_t next_set;
    next_set = predicted_next_set();
    expect_equal("open count", st_cfg_status.open_count,
                 window.size() + (st_rtr_open_valid ? 1 : 0));
    settle_count++;
    if (model_running && !st_rtr_open_valid && settle_count > 3 && arm_queue.size() == 0) begin
      expect_equal("next mask", st_rtr_next_mask, next_set.link_mask);
    end

    // The window must fill whenever it has room and the slot is free
    if (model_running && !st_rtr_open_valid && arm_queue.size() == 0 &&
        window.size() < next_set.depth && !model_slot_busy[model_next_open_id[SlotW-1:0]]) begin
      open_starve++;
      if (open_starve == OpenPatience) fail("window has room but no slice opens");
    end else begin
      open_starve = 0;
    end

    // A waiting beyond item must slide a full window
    if (model_running && item_valid && item_beyond_now && !st_rtr_open_valid &&
        !st_rtr_close_valid && window.size() >= next_set.depth && depth_hold_history == '0) begin
      slide_starve++;
      if (slide_starve == SlidePatience)
        fail("item waits beyond a full window but no slice closes");
    end else begin
      slide_starve = 0;
    end
  endfunction

  // Oldest open slice as the watermark tracker sees it: opened and not yet decided closed
  function automatic void check_oldest();
    int unsigned first;
    first = st_rtr_close_valid ? 1 : 0;
    checks++;
    if (window.size() > first) begin
      slice_id_t id;
      id = window[first];
      expect_equal("oldest valid", st_wm_oldest_valid, 1);
      expect_equal("oldest ID", st_wm_oldest.slice_id, id);
      expect_equal("oldest start", st_wm_oldest.start, slices[id].start);
      expect_equal("oldest ticks", st_wm_oldest.ticks, slices[id].set.slice_ticks);
      expect_equal("oldest mask", st_wm_oldest.link_mask, slices[id].set.link_mask);
    end else if (st_rtr_open_valid) begin
      expect_equal("oldest valid", st_wm_oldest_valid, 1);
      expect_equal("oldest ID", st_wm_oldest.slice_id, st_rtr_open.slice_id);
      expect_equal("oldest start", st_wm_oldest.start, st_rtr_open.start);
      expect_equal("oldest ticks", st_wm_oldest.ticks, st_rtr_open.ticks);
      expect_equal("oldest mask", st_wm_oldest.link_mask, st_rtr_open.link_mask);
    end else begin
      expect_equal("oldest valid", st_wm_oldest_valid, 0);
    end
    expect_equal("tracker running", st_wm_running, st_rtr_running);
  endfunction

  // Router view of the waiting item
  function automatic void update_item();
    item_beyond_now = 1'b0;
    item_far_now = 1'b0;
    if (item_valid) begin
      if (!model_running || !st_rtr_running) begin
        item_valid = 1'b0;
      end else if (item_time < window_newest_end()) begin
        item_valid = 1'b0;
      end else if (st_rtr_next_mask[item_link]) begin
        item_beyond_now = 1'b1;
        item_far_now = far_beyond(item_time);
      end else begin
        // Retire an item whose link left the next mask, as if it were dropped or overtaken
        item_valid = 1'b0;
      end
    end
    item_waiting_last = item_valid;
    item_beyond_last  = item_beyond_now;
  endfunction

  // Drives for the next cycle
  task automatic drive_models();
    bit chain_used;
    int unsigned pick;

    // Router
    rtr_st_open_ready  <= ($urandom_range(0, 99) < open_ready_percent);
    rtr_st_close_ready <= ($urandom_range(0, 99) < close_ready_percent);
    // Tag the request with the view it was formed against, and now and then send a request
    // from an older view, which the table must ignore
    beyond_pipe = {beyond_pipe[MaxLag-2:0], item_beyond_now};
    far_pipe = {far_pipe[MaxLag-2:0], item_far_now};
    for (int stage = MaxLag - 1; stage > 0; stage--)
      beyond_tag_pipe[stage] = beyond_tag_pipe[stage-1];
    beyond_tag_pipe[0] = st_rtr_window_tag;
    // The router asks for no slide in the cycle after its close gate
    depth_hold_history = {depth_hold_history[0], rtr_st_depth_hold};
    if (rtr_st_depth_hold) held_depth_cycles++;
    rtr_st_depth_hold <= depth_hold_asked;
    if (rtr_st_depth_hold) begin
      rtr_st_beyond <= 1'b0;
      rtr_st_far <= 1'b0;
      rtr_st_beyond_tag <= beyond_tag_pipe[router_lag-1];
    end else if (!beyond_pipe[router_lag-1] && $urandom_range(0, 99) < stale_percent) begin
      // Stay clear of the next tag too, which the table can reach in this same cycle
      rtr_st_beyond <= 1'b1;
      rtr_st_far <= $urandom_range(0, 1);
      rtr_st_beyond_tag <= st_rtr_window_tag - window_tag_t'($urandom_range(
          1, 2 ** WindowTagW - 2
      ));
      stale_requests++;
    end else begin
      rtr_st_beyond <= beyond_pipe[router_lag-1];
      rtr_st_far <= far_pipe[router_lag-1];
      rtr_st_beyond_tag <= beyond_tag_pipe[router_lag-1];
    end

    // Watermark results, mostly for the oldest slice, some for another one
    watermark_valid_last = wm_st_close_valid;
    watermark_id_last = wm_st_close_id;
    dead_mask_last = wm_st_dead_mask;
    wm_st_close_valid <= 1'b0;
    if (window.size() != 0 && $urandom_range(0, 99) < watermark_percent) begin
      wm_st_close_valid <= 1'b1;
      unique case ($urandom_range(
          0, 5
      ))
        0: wm_st_close_id <= window[0] - 1;
        1: wm_st_close_id <= window[$] + 1;
        2: wm_st_close_id <= window[window.size()-1];
        default: wm_st_close_id <= window[0];
      endcase
    end
    if ($urandom_range(0, 15) == 0) begin
      wm_st_dead_mask <= link_mask_t'($urandom) & link_mask_t'($urandom) & link_mask_t'($urandom);
    end

    // Page assembly finalizes closed slices in order, then flushes them
    chain_used = 1'b0;
    pa_st_chain_valid <= 1'b0;
    pa_st_trunc_valid <= 1'b0;
    if (finalize_queue.size() != 0) begin
      if (finalize_queue[0].wait_cycles != 0) begin
        finalize_queue[0].wait_cycles--;
      end else if (finalize_queue[0].reports != 0) begin
        slice_id_t id;
        link_t link;
        id   = finalize_queue[0].slice_id;
        link = pick_link(slices[id].set.link_mask);
        pa_st_chain_valid <= 1'b1;
        pa_st_chain_slot  <= finalize_queue[0].slot;
        pa_st_chain_link  <= link;
        slices[id].chain_mask[link] = 1'b1;
        finalize_queue[0].reports--;
        chain_used = 1'b1;
      end else begin
        pending_t flush;
        flush.slice_id = finalize_queue[0].slice_id;
        flush.slot = finalize_queue[0].slot;
        flush.due = edge_count + $urandom_range(1, flush_delay_max);
        if (flush_queue.size() != 0 && flush_queue[$].due >= flush.due) begin
          flush.due = flush_queue[$].due + 1;
        end
        flush_queue.push_back(flush);
        void'(finalize_queue.pop_front());
      end
    end
    if (!chain_used && window.size() != 0 && $urandom_range(0, 99) < chain_percent) begin
      slice_id_t id;
      link_t link;
      id   = window[$urandom_range(0, window.size()-1)];
      link = pick_link(slices[id].set.link_mask);
      pa_st_chain_valid <= 1'b1;
      pa_st_chain_slot  <= slices[id].slot;
      pa_st_chain_link  <= link;
      slices[id].chain_mask[link] = 1'b1;
    end
    if (window.size() != 0 && $urandom_range(0, 999) < trunc_permille) begin
      slice_id_t id;
      id = window[$urandom_range(0, window.size()-1)];
      pa_st_trunc_valid <= 1'b1;
      pa_st_trunc_slot  <= slices[id].slot;
      slices[id].truncated = 1'b1;
    end

    // Page assembly starts pages in open slices, up to two a cycle
    for (int lane = 0; lane < 2; lane++) begin
      pa_st_page_valid[lane] <= 1'b0;
      if (window.size() != 0 && $urandom_range(0, 99) < page_percent) begin
        pa_st_page_valid[lane] <= 1'b1;
        pa_st_page_slot[lane]  <= slices[window[$urandom_range(0, window.size()-1)]].slot;
      end
    end

    // The buffer manager reports chains final until their slice's flush is on its way
    bm_chain_final_valid <= 1'b0;
    if ($urandom_range(0, 99) < final_percent) begin
      slice_id_t candidates[$];
      foreach (window[index]) candidates.push_back(window[index]);
      foreach (finalize_queue[index]) candidates.push_back(finalize_queue[index].slice_id);
      if (candidates.size() != 0) begin
        slice_id_t id;
        id = candidates[$urandom_range(0, candidates.size()-1)];
        if (slices[id].chain_mask != '0) begin
          bm_chain_final_valid <= 1'b1;
          bm_chain_final.slot  <= slices[id].slot;
          bm_chain_final.link  <= pick_link(slices[id].chain_mask);
        end
      end
    end

    // The tracker answers the candidate of a few cycles back, now and then for the wrong
    // slice, with a forecast around the candidate's emission time
    for (int lag = ForecastLag - 1; lag > 0; lag--) begin
      cand_hist_valid[lag] = cand_hist_valid[lag-1];
      cand_hist_id[lag] = cand_hist_id[lag-1];
    end
    cand_hist_valid[0] = st_wm_cand_valid;
    cand_hist_id[0] = st_wm_cand.slice_id;
    if (forecast_model) begin
      // Answer the model's own candidate, also while the table hides it from the tracker
      wm_st_forecast_valid <= 1'b1;
      wm_st_forecast_id <= present_next_id;
      wm_st_forecast <= forecast_value;
    end else if (forecast_hold) begin
      wm_st_forecast_valid <= st_wm_cand_valid;
      wm_st_forecast_id <= st_wm_cand.slice_id;
      wm_st_forecast <= forecast_value;
    end else begin
      int unsigned lag;
      int unsigned draw;
      int unsigned wrong;
      int unsigned offset;
      // Draw every cycle, so the stream does not depend on what the table shows
      lag = $urandom_range(1, ForecastLag - 1);
      draw = $urandom_range(0, 99);
      wrong = $urandom_range(0, 19);
      offset = $urandom_range(0, 2 * forecast_spread);
      wm_st_forecast_valid <= 1'b0;
      if (cand_hist_valid[lag] && draw < forecast_percent) begin
        slice_id_t id;
        longint signed value;
        id = cand_hist_id[lag];
        if (wrong == 0) id = id + 1;
        value = 0;
        if (slices.exists(id)) value = CyclesPerPage * slices[id].pages_now;
        value = value + offset - forecast_spread;
        if (value < 0) value = 0;
        if (value > 1_000_000) value = 1_000_000;
        wm_st_forecast_valid <= 1'b1;
        wm_st_forecast_id <= id;
        wm_st_forecast <= forecast_t'(value);
      end
    end

    // Buffer manager flushes in order and finishes releases in any order
    bm_st_flush_valid <= 1'b0;
    if (flush_queue.size() != 0 && flush_queue[0].due <= edge_count) begin
      pending_t flush;
      flush = flush_queue.pop_front();
      bm_st_flush_valid <= 1'b1;
      bm_st_flush_slot  <= flush.slot;
    end
    bm_st_rel_ready <= ($urandom_range(0, 99) < release_ready_percent);
    bm_st_rel_done_valid <= 1'b0;
    if (release_list.size() != 0) begin
      pick = $urandom_range(0, release_list.size() - 1);
      if (release_list[pick].due <= edge_count) begin
        bm_st_rel_done_valid <= 1'b1;
        bm_st_rel_done_slot  <= release_list[pick].slot;
        slices[release_list[pick].slice_id].freed = 1'b1;
        release_list.delete(pick);
      end
    end

    // Lanes finish out of order
    for (int lane = 0; lane < NumUplinks; lane++) begin
      fmt_st_done_valid[lane] <= 1'b0;
      if (lane_busy[lane] && !lane_wait_done[lane] && lane_finish[lane] <= edge_count) begin
        slice_id_t  id;
        lane_done_t done;
        id = lane_slice[lane];
        done = '0;
        done.slot = slices[id].slot;
        done.slot_count = slot_count_t'(1);
        if ($urandom_range(0, 99) < poison_percent) begin
          done.poison_mask = slices[id].chain_mask & link_mask_t'($urandom);
        end
        fmt_st_done_valid[lane] <= 1'b1;
        fmt_st_done[lane] <= done;
        done_slice[lane] = id;
        lane_finish[lane] = NoStop;
        beat_pending[lane] = 1'b1;
        beat_due[lane] = edge_count + (($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 40));
      end

      // The last beat leaves with the completion or some cycles later, as under XOFF
      last_beat[lane] <= 1'b0;
      if (beat_pending[lane] && beat_due[lane] <= edge_count) begin
        last_beat[lane] <= 1'b1;
        beat_pending[lane] = 1'b0;
      end
    end
    us_st_rec_ready <= !record_stall && (lane_busy != '1) && ($urandom_range(
        0, 99
    ) < record_ready_percent);
    lane_offer <= idle_lane_offer();
  endtask

  // Local time, one tick every 15 cycles
  always @(posedge clk) begin
    if (tick_phase == CyclesPerTick - 1) begin
      tick_phase <= 0;
      tbase_st_local_time <= tbase_st_local_time + 1'b1;
    end else begin
      tick_phase <= tick_phase + 1;
    end
  end

  // Follow the unit's own reset stage, which holds its logic in reset for a few edges more
  bw_reset_stage_model core_reset_model (
      .clk        (clk),
      .rst_n      (rst_n),
      .stage      (core_reset_stage),
      .local_rst_n(core_rst_n)
  );

  // Models and checks, on the values the device samples at this edge
  always @(posedge clk) begin
    edge_count++;
    if (!core_rst_n) begin
      reset_models();
      drive_idle();
    end else begin
      bit running_now;
      running_now = model_running;
      trig_slices_now = (model_slot_busy & model_slot_triggered) != '0;
      slot_busy_now = model_slot_busy;
      observe_run_control();
      observe_inputs();
      check_arm_done();
      check_oldest();
      check_window();
      check_early_load();
      check_candidate();
      check_open();
      check_close();
      skip_triggered();
      check_record();
      check_done();
      predict_early(running_now);
      observe_reports();
      check_release();
      check_latency();
      check_views();
      check_trig_guard();
      update_item();
      drive_models();
    end
  end

  // Sequence helpers
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_traffic(int unsigned ready_percent, int unsigned lag, int unsigned lane_max);
    open_ready_percent = ready_percent;
    close_ready_percent = ready_percent;
    release_ready_percent = ready_percent;
    record_ready_percent = ready_percent;
    router_lag = lag;
    lane_min_cycles = 6;
    lane_max_cycles = lane_max;
  endtask

  task automatic start_run(slice_id_t first_id, tick_time_t start_time, cfg_set_t set);
    @(posedge clk);
    cfg_st_run   <= '{first_slice_id: first_id, start_time: start_time};
    cfg_st_set   <= set;
    cfg_st_start <= 1'b1;
    @(posedge clk);
    cfg_st_start <= 1'b0;
  endtask

  task automatic stop_run();
    @(posedge clk);
    cfg_st_stop <= 1'b1;
    @(posedge clk);
    cfg_st_stop <= 1'b0;
  endtask

  task automatic arm(slice_id_t target, cfg_set_t set, output reason_e reason);
    int unsigned answered;
    answered = arm_done_count;
    @(posedge clk);
    cfg_st_arm_valid <= 1'b1;
    cfg_st_arm <= '{target: target, set: set};
    @(posedge clk);
    cfg_st_arm_valid <= 1'b0;
    while (arm_done_count == answered) @(posedge clk);
    reason = last_arm_reason;
  endtask

  task automatic expect_arm(slice_id_t target, cfg_set_t set, reason_e expected);
    reason_e reason;
    arm(target, set, reason);
    expect_equal($sformatf("reason for a commit to %0h", target), reason, expected);
  endtask

  // Post the waiting item at a falling edge, some whole slices past the newest open slice, on
  // link 0 or on a link of the next mask. A test thread and the checks wake on the same rising
  // edge in an order that differs between simulators, so the item and the model it is read
  // against must not change there.
  task automatic push_item(int unsigned slices_ahead, bit any_link);
    while (item_valid) @(posedge clk);
    if (clk) @(negedge clk);
    item_time = window_newest_end();
    if (window.size() != 0)
      item_time += tick_time_t'(slices_ahead * slices[window[$]].set.slice_ticks);
    item_link  = any_link ? pick_link(st_rtr_next_mask) : '0;
    item_valid = 1'b1;
  endtask

  // Wait for a falling edge with no open offered and, in a run, a slice open
  task automatic wait_window_settled();
    do @(negedge clk); while (st_rtr_open_valid || (model_running && window.size() == 0));
  endtask

  task automatic wait_item(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (item_valid) begin
      @(posedge clk);
      waited++;
      if (waited == limit) begin
        fail("waiting item was never taken");
        item_valid = 1'b0;
      end
    end
  endtask

  // Slide the window by asking for a tick just past its newest slice
  task automatic slide(int unsigned count, int unsigned limit);
    repeat (count) begin
      wait_window_settled();
      push_item(0, 1'b1);
      wait_item(limit);
    end
  endtask

  // Catch up with an item far beyond the window, by depth closes alone
  task automatic catch_up(int unsigned slices_ahead, int unsigned limit, output int unsigned cycles);
    int unsigned closes;
    wait_window_settled();
    closes = depth_closes;
    cycles = 0;
    push_item(slices_ahead, 1'b1);
    while (item_valid && cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
    if (item_valid) fail("item far beyond the window was never taken");
    item_valid = 1'b0;

    // Leave no item waiting, so a close made on a spent credit is seen
    wait_quiet(30);
    $display("%s: %0d depth closes in %0d cycles for an item %0d slices ahead", test_name,
             depth_closes - closes, cycles, slices_ahead);
  endtask

  task automatic wait_quiet(int unsigned cycles);
    int unsigned quiet;
    quiet = 0;
    while (quiet < cycles) begin
      @(posedge clk);
      if (st_rtr_open_valid || st_rtr_close_valid || item_valid) quiet = 0;
      else quiet++;
    end
  endtask

  task automatic wait_drained(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!st_cfg_status.drained && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (!st_cfg_status.drained) begin
      fail("run did not drain");
      return;
    end
    wait_cycles(8);
    expect_equal("running after drain", st_cfg_status.running, 0);
    expect_equal("open count after drain", st_cfg_status.open_count, 0);
    expect_equal("router running after drain", st_rtr_running, 0);
    expect_equal("started after drain", st_rtr_started, 1);
    expect_equal("run start time", st_rtr_run_start_time, model_run_start);
    expect_equal("open window after drain", window.size(), 0);
    expect_equal("slots in use after drain", model_slot_busy, 0);
    expect_equal("latencies not reported", latency_expected.size(), 0);
    expect_equal("slices dispatched", model_next_dispatch_id, model_next_open_id);
    expect_equal("slices released", model_next_release_id, model_next_open_id);
    expect_equal("opened epoch", st_cfg_status.opened_epoch, model_epoch);
    expect_equal("emitted epoch", st_cfg_status.emitted_epoch, model_emitted_epoch);
    if (model_next_open_id != model_first_id) begin
      expect_equal("newest slice", st_cfg_status.newest_slice_id, model_next_open_id - 1);
    end
    foreach (slices[id]) begin
      checks++;
      if (!(slices[id].dispatched && slices[id].done && slices[id].released &&
            slices[id].freed)) begin
        fail($sformatf("slice %0h did not complete its life", id));
      end
      checks++;
      if (slices[id].early_taken != slices[id].done_event) begin
        fail($sformatf(
             "slice %0h handed over early %0d with %0d done events",
             id,
             slices[id].early_taken,
             slices[id].done_event
             ));
      end
    end
  endtask

  task automatic reset_device(int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    cfg_st_start <= 1'b0;
    cfg_st_stop <= 1'b0;
    cfg_st_arm_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    wait_core_out_of_reset();
  endtask

  // Return at the edge that releases the unit's logic, so the next access lands in its first
  // cycle out of reset
  task automatic wait_core_out_of_reset();
    do @(posedge clk); while (!core_reset_stage[ResetStages-2]);
  endtask

  // Phase 1: reset values and a commit before any run
  task automatic phase_reset_values();
    $display("%s: reset values", test_name);
    wait_cycles(4);
    checks++;
    if (st_cfg_status != '0) fail("status not zero after reset");
    expect_equal("open valid after reset", st_rtr_open_valid, 0);
    expect_equal("close valid after reset", st_rtr_close_valid, 0);
    expect_equal("record valid after reset", st_us_rec_valid, 0);
    expect_equal("release valid after reset", st_bm_rel_valid, 0);
    expect_equal("started after reset", st_rtr_started, 0);
    expect_equal("running after reset", st_rtr_running, 0);
    expect_arm(32'd5, random_set(), REASON_NOT_RUNNING);
  endtask

  // Phase 2: a plain run across the ID and time wrap, then a stop
  task automatic phase_basic();
    cfg_set_t set;
    $display("%s: basic run across the ID wrap", test_name);
    set_traffic(70, 2, 40);
    set = make_set(64, 4, 24'hFF_0FF3, 4);
    start_run(32'hFFFF_FFF0, 48'hFFFF_FFFF_FF80, set);
    wait_cycles(20);
    expect_equal("running", st_cfg_status.running, 1);
    expect_equal("started", st_rtr_started, 1);
    slide(40, 400);
    stop_run();
    wait_cycles(2);
    expect_arm(model_next_open_id + 3, set, REASON_NOT_RUNNING);
    wait_drained(20_000);
    expect_arm(model_next_open_id + 3, set, REASON_NOT_RUNNING);
    expect_arm(model_first_id, set, REASON_TARGET_OPENED);
  endtask

  // Phase 9: items far beyond the window, taken by back-to-back depth closes, also while a
  // commit to longer slices is armed in the middle of the catch-up
  task automatic phase_catch_up();
    cfg_set_t set;
    cfg_set_t longer;
    reason_e reason;
    int unsigned cycles;
    $display("%s: catch-up by depth closes", test_name);
    set_traffic(100, 2, 8);
    set = make_set(64, 8, 24'hFF_FFFF, 4);
    start_run(32'h0000_0100, 48'h0000_0010_0000, set);
    wait_quiet(20);
    catch_up(40, 2000, cycles);
    checks++;
    if (cycles > 6 * 40) fail($sformatf("40 depth closes took %0d cycles", cycles));

    set_traffic(70, 3, 20);
    catch_up(40, 6000, cycles);

    // The router's close gate stops a catch-up on a far credit within a cycle, and the catch-up
    // goes on once the gate opens
    set_traffic(100, 2, 8);
    fork
      catch_up(40, 6000, cycles);
      begin
        int unsigned first_close;
        int unsigned before_gate;
        int unsigned during_gate;
        first_close = depth_closes;
        wait_cycles(40);
        before_gate = depth_closes - first_close;
        depth_hold_asked = 1'b1;
        wait_cycles(3);
        during_gate = depth_closes;
        wait_cycles(80);
        depth_hold_asked = 1'b0;
        $display("%s: %0d depth closes before the close gate, %0d while it stood", test_name,
                 before_gate, depth_closes - during_gate);
        checks++;
        if (before_gate < 4) fail("too few depth closes before the close gate");
        checks++;
        if (depth_closes != during_gate) fail("depth closes while the close gate stood");
      end
    join

    set_traffic(100, 2, 8);
    longer = make_set(512, 8, 24'hFF_FFFF, 4);
    fork
      catch_up(30, 6000, cycles);
      begin
        wait_cycles(12);
        arm(model_next_open_id + 2, longer, reason);
        expect_equal("reason for a commit during the catch-up", reason, REASON_NONE);
      end
    join
    stop_run();
    wait_drained(20_000);
  endtask

  // Phase 3: commits swept across the cycle their target opens
  task automatic phase_commit_sweep();
    cfg_set_t base;
    cfg_set_t change;
    slice_id_t target;
    reason_e reason;
    int unsigned accepted;
    int unsigned refused;
    $display("%s: commit sweep across the target's open", test_name);
    set_traffic(100, 2, 30);
    base = make_set(32, 3, '1, 4);
    start_run(32'h0000_1A40, 48'h0000_0100_0000, base);
    wait_quiet(30);
    accepted = 0;
    refused  = 0;
    for (int offset = -4; offset <= 16; offset++) begin
      wait_quiet(20);
      target = model_next_open_id;
      change = make_set((offset % 2 == 0) ? 48 : 32, 3, link_mask_t'($urandom) | 24'h1, 4);
      fork
        begin
          if (offset < 0) wait_cycles(-offset);
          push_item(0, 1'b0);
        end
        begin
          if (offset > 0) wait_cycles(offset);
          arm(target, change, reason);
        end
      join
      wait_item(200);
      wait_quiet(20);
      if (reason == REASON_NONE) accepted++;
      else if (reason == REASON_TARGET_OPENED) refused++;
      else fail($sformatf("sweep commit refused with reason %0d", reason));
      checks++;
      if (!slices.exists(target)) fail("sweep target did not open");
      else if (reason == REASON_NONE && slices[target].set != change) begin
        fail("accepted commit not applied at its target");
      end
    end
    $display("%s: sweep accepted %0d, refused %0d, %0d refused in the cycle the target opened",
             test_name, accepted, refused, same_cycle_refusals);
    checks++;
    if (accepted == 0 || refused == 0 || same_cycle_refusals == 0) begin
      fail("commit sweep did not straddle the target's open");
    end

    // Sweep a second commit across the open that consumes the armed one
    accepted = 0;
    refused  = 0;
    for (int offset = -4; offset <= 16; offset++) begin
      wait_quiet(20);
      target = model_next_open_id;
      expect_arm(target, make_set(32, 3, '1, 4), REASON_NONE);
      change = make_set(40, 3, '1, 2);
      fork
        begin
          if (offset < 0) wait_cycles(-offset);
          push_item(0, 1'b0);
        end
        begin
          if (offset > 0) wait_cycles(offset);
          arm(target + 2, change, reason);
        end
      join
      wait_item(200);
      if (reason == REASON_NONE) accepted++;
      else if (reason == REASON_ARMED) refused++;
      else fail($sformatf("second commit refused with reason %0d", reason));
      slide(3, 400);
      wait_quiet(20);
      checks++;
      if (reason == REASON_NONE && slices[target+2].set != change) begin
        fail("second commit not applied at its target");
      end
    end
    $display("%s: second commit accepted %0d, refused %0d", test_name, accepted, refused);
    checks++;
    if (accepted == 0 || refused == 0) fail("second commit sweep did not straddle the open");
    stop_run();
    wait_drained(20_000);
  endtask

  // Phase 3b: a stop swept across the cycle an armed target opens
  task automatic phase_stop_sweep();
    cfg_set_t base;
    cfg_set_t change;
    slice_id_t target;
    int unsigned applied;
    int unsigned dropped;
    $display("%s: stop sweep across an armed target's open", test_name);
    base = make_set(32, 3, '1, 4);
    applied = 0;
    dropped = 0;
    for (int offset = 0; offset <= 20; offset++) begin
      start_run(32'h0000_2B00, 48'h0000_0200_0000, base);
      wait_quiet(30);
      target = model_next_open_id;
      change = make_set(48, 3, link_mask_t'($urandom) | 24'h1, 4);
      expect_arm(target, change, REASON_NONE);
      wait_quiet(10);

      // Slide the window to open the target, and stop after the offset
      push_item(0, 1'b0);
      wait_cycles(offset);
      stop_run();
      wait_drained(20_000);

      // Check the target opened with the new set and epoch, or not at all
      if (slices.exists(target)) begin
        applied++;
        checks++;
        if (slices[target].set != change || slices[target].epoch != 1) begin
          fail("target opened at a stop without its armed set");
        end
      end else begin
        dropped++;
      end
    end
    $display("%s: stop sweep applied %0d, dropped %0d, %0d targets opened in the stop cycle",
             test_name, applied, dropped, stop_cycle_opens);
    checks++;
    if (applied == 0 || dropped == 0 || stop_cycle_opens == 0) begin
      fail("stop sweep did not straddle the target's open");
    end
  endtask

  // Phase 4: armed commits, refusals and a window-depth change
  task automatic phase_commit_rules();
    cfg_set_t set;
    cfg_set_t shallow;
    cfg_set_t deep;
    slice_id_t target;
    int unsigned peak;
    $display("%s: commit rules and window depth changes", test_name);
    set_traffic(80, 3, 30);
    set = make_set(100, 8, 24'hFF_FFFF, 4);
    start_run(32'h0000_0200, 48'h0000_0000_1000, set);
    wait_quiet(40);
    expect_equal("window filled", window.size(), 8);

    // One commit armed at a time
    target  = model_next_open_id + 5;
    shallow = make_set(80, 3, 24'h00_FFFF, 2);
    expect_arm(target, shallow, REASON_NONE);
    expect_arm(target + 1, random_set(), REASON_ARMED);
    expect_arm(target - 2, random_set(), REASON_ARMED);
    expect_arm(model_next_open_id - 1, random_set(), REASON_TARGET_OPENED);
    expect_equal("armed mask to the router", st_rtr_armed_mask, shallow.link_mask);

    // Shrink the window at the target
    slide(12, 600);
    wait_quiet(30);
    expect_equal("armed mask once applied", st_rtr_armed_mask, 0);
    checks++;
    if (!slices.exists(target) || slices[target].set != shallow) fail("depth commit not applied");
    expect_equal("epoch after first commit", slices[target].epoch, 1);
    expect_equal("epoch before target", slices[target-1].epoch, 0);
    expect_equal("window after shrink", window.size(), 3);

    // Grow it again
    target = model_next_open_id + 2;
    deep   = make_set(40, 12, 24'hF0_FFFF, 4);
    expect_arm(target, deep, REASON_NONE);
    slide(1, 600);
    wait_quiet(30);
    peak = window.size();
    if (id_before(model_next_open_id - 1, target)) begin
      slide(2, 600);
      wait_quiet(30);
      peak = window.size();
    end
    expect_equal("window after growth", peak, 12);
    expect_equal("epoch after second commit", slices[target].epoch, 2);

    // A stop drops an armed commit
    expect_arm(model_next_open_id + 100, random_set(), REASON_NONE);
    stop_run();
    wait_cycles(2);
    expect_equal("armed mask after the stop", st_rtr_armed_mask, 0);
    expect_arm(model_next_open_id + 100, random_set(), REASON_NOT_RUNNING);
    wait_drained(20_000);
  endtask

  // Phase 5: slots held by slow lanes block the next open
  task automatic phase_slot_pressure();
    cfg_set_t set;
    $display("%s: slot pressure and simultaneous lane completions", test_name);
    set_traffic(90, 1, 20);
    release_ready_percent = 100;
    release_delay_max = 1;
    lane_align = 1'b1;
    set = make_set(16, 16, 24'hFF_FFFF, 4);
    start_run(32'h7FFF_FFF8, 48'h8000_0000_0000, set);
    wait_quiet(40);
    record_stall = 1'b1;
    fork
      slide(40, 3000);
      begin
        wait_cycles(600);
        expect_equal("slots in use under pressure", model_slot_busy, 32'hFFFF_FFFF);
        record_stall = 1'b0;
      end
    join
    stop_run();
    wait_drained(20_000);
    lane_align = 1'b0;
    checks++;
    if (multi_done_cycles == 0) fail("no cycle with several lane completions");
  endtask

  // Phase 5b: under TRUNCATE overload with every slot busy, waiting hits are dropped for as
  // long as the next slot stays busy, even while the router reports drops every cycle
  task automatic phase_drop_waiting();
    cfg_set_t set;
    int unsigned low_cycles;
    $display("%s: waiting hits dropped while the next slot is busy", test_name);
    set_traffic(90, 1, 20);
    release_ready_percent = 100;
    release_delay_max = 1;
    set = make_set(16, 16, 24'hFF_FFFF, 4);
    set.policy = POLICY_TRUNCATE;
    start_run(32'h0000_0100, 48'h0000_0010_0000, set);
    wait_quiet(40);
    record_stall = 1'b1;
    fork
      slide(40, 3000);
      begin
        wait_cycles(600);
        expect_equal("slots in use before the drops", model_slot_busy, 32'hFFFF_FFFF);
        adm_st_overload <= 1'b1;
        wait_cycles(4);
        expect_equal("drop waiting under overload", st_rtr_drop_waiting, 1);

        // Report a dropped hit in every cycle, as a router draining full receivers does
        low_cycles = 0;
        for (int i = 0; i < 40; i++) begin
          @(posedge clk);
          rtr_st_drop_valid <= 1'b1;
          rtr_st_drop_busy  <= 1'b1;
          if (!st_rtr_drop_waiting) low_cycles++;
        end
        expect_equal("cycles without drops while the slot is busy", low_cycles, 0);
        @(posedge clk);
        rtr_st_drop_valid <= 1'b0;
        rtr_st_drop_busy  <= 1'b0;
        adm_st_overload   <= 1'b0;
        wait_cycles(4);
        expect_equal("drop waiting after overload", st_rtr_drop_waiting, 0);
        record_stall = 1'b0;
      end
    join
    stop_run();
    wait_drained(20_000);
  endtask

  // Phase 6: random runs with random commits
  task automatic phase_random(int unsigned runs, int unsigned slides);
    reason_e reason;
    $display("%s: %0d random runs", test_name, runs);
    for (int run = 0; run < runs; run++) begin
      set_traffic($urandom_range(40, 100), $urandom_range(1, MaxLag), $urandom_range(8, 200));
      chain_percent = $urandom_range(5, 60);
      trunc_permille = $urandom_range(0, 20);
      poison_percent = $urandom_range(0, 30);
      watermark_percent = $urandom_range(2, 20);
      flush_delay_max = $urandom_range(1, 40);
      release_delay_max = $urandom_range(1, 40);
      page_percent = $urandom_range(0, 60);
      final_percent = $urandom_range(0, 50);
      forecast_percent = $urandom_range(0, 90);
      forecast_spread = $urandom_range(0, 300);
      forecast_hold = ($urandom_range(0, 1) == 0);
      forecast_value = forecast_t'($urandom_range(0, 2000));
      start_run(slice_id_t'($urandom), {16'($urandom), 32'($urandom)}, random_set());
      for (int step = 0; step < slides; step++) begin
        if ($urandom_range(0, 3) == 0) begin
          arm(model_next_open_id + slice_id_t'($urandom_range(0, 8)) - 2, random_set(), reason);
        end
        slide($urandom_range(1, 3), 2000);
      end
      stop_run();
      wait_drained(40_000);
    end
    watermark_percent = 0;
    page_percent = 0;
    final_percent = 0;
    forecast_percent = 0;
    forecast_hold = 1'b0;
  endtask

  // Phase 6b: early dispatch. A forecast above the emission time keeps the slices back, one at
  // zero sends each open slice early, a slice completing while its early record waits leaves
  // as an ordinary record, and a stop closes several slices whose records are under way.
  task automatic phase_early();
    cfg_set_t set;
    int unsigned count_before;
    slice_id_t waiting_id;
    $display("%s: early dispatch", test_name);
    set_traffic(90, 2, 40);
    page_percent = 40;
    final_percent = 30;
    chain_percent = 40;
    trunc_permille = 0;
    set = make_set(64, 4, 24'hFF_FFFF, 4);
    forecast_hold = 1'b1;
    forecast_value = forecast_t'(1_000_000);
    start_run(32'h0000_3000, 48'h0000_0200_0000, set);
    wait_quiet(40);
    count_before = early_records;
    slide(6, 600);
    wait_quiet(60);
    expect_equal("early records with a distant close", early_records, count_before);

    // Forecast within the emission time
    forecast_value = '0;
    wait_cycles(60);
    checks++;
    if (early_records < count_before + 3) fail("open slices were not dispatched early");
    slide(6, 2000);
    wait_quiet(60);

    // A forecast of exactly ten pages: each slice goes in the cycle its emission time reaches it
    forecast_value = forecast_t'(10 * CyclesPerPage);
    count_before   = early_records;
    repeat (8) begin
      wait_cycles(120);
      slide(1, 4000);
    end
    wait_quiet(60);
    checks++;
    if (early_records < count_before + 4) fail("slices were not dispatched at ten pages");
    forecast_value = '0;
    wait_quiet(60);

    // Hold the record of the next slice to open until that slice completes
    record_stall = 1'b1;
    count_before = early_converted;
    slide(1, 2000);
    wait_cycles(40);
    checks++;
    if (!(st_us_rec_valid && st_us_rec.early)) begin
      fail("no early record waits for a lane");
    end else begin
      waiting_id = st_us_rec.slice_id;
      slide(set.depth, 4000);
      wait_cycles(200);
      checks++;
      if (!(st_us_rec_valid && !st_us_rec.early && st_us_rec.slice_id == waiting_id)) begin
        fail("waiting record did not become ordinary");
      end
    end
    record_stall = 1'b0;
    wait_cycles(20);
    expect_equal("records turned ordinary", early_converted, count_before + 1);

    // Stop with several early records under way
    wait_cycles(80);
    checks++;
    if ($countones(lane_wait_done) < 2) fail("fewer than two early records under way at the stop");
    stop_run();
    wait_drained(20_000);
    forecast_hold = 1'b0;
    page_percent  = 0;
    final_percent = 0;
  endtask

  // Phase 6c: a triggered commit armed far ahead leaves early dispatch running. Once its target
  // opens, the streaming slices older than the target still go early, the triggered slices hold
  // back a later streaming epoch while they are kept, and early dispatch returns once they leave.
  task automatic phase_early_triggered();
    cfg_set_t set;
    cfg_set_t triggered;
    slice_id_t target;
    slice_id_t back;
    int unsigned count_before;
    int unsigned newer_before;
    int unsigned blocked_before;
    $display("%s: early dispatch around a triggered epoch", test_name);
    set_traffic(90, 2, 40);
    page_percent = 40;
    final_percent = 30;
    chain_percent = 40;
    trunc_permille = 0;
    set = make_set(64, 4, 24'hFF_FFFF, 4);
    triggered = make_set(64, 4, 24'hFF_FFFF, 4);
    triggered.mode = MODE_TRIGGERED;
    forecast_hold = 1'b1;
    forecast_value = '0;
    start_run(32'h0000_5000, 48'h0000_0300_0000, set);
    wait_quiet(40);

    // Arm the switch far ahead
    target = model_next_open_id + 24;
    expect_arm(target, triggered, REASON_NONE);
    wait_cycles(6);
    expect_equal("trigger-latency guard with a triggered set armed", st_cfg_trig_busy, 1);
    count_before = early_loads;
    slide(12, 2000);
    wait_quiet(60);
    checks++;
    if (early_loads < count_before + 4) begin
      fail("early dispatch stopped while a triggered set was only armed");
    end

    // Keep the slices before the target back until it opens, then let them go early. The
    // forecast answers the model's candidate from here on, so a load the rule allows or forbids
    // is judged even while the table hides the candidate from the tracker.
    $display("%s: streaming slices older than the triggered target", test_name);
    forecast_hold  = 1'b0;
    forecast_model = 1'b1;
    forecast_value = forecast_t'(1_000_000);
    while (id_before(model_next_open_id, target + 1)) slide(1, 2000);
    wait_quiet(20);
    expect_equal("triggered slice in the table", trig_slices_now, 1);
    checks++;
    if (!id_before(present_next_id, target)) fail("no streaming slice left open before the target");
    count_before   = early_loads;
    newer_before   = early_newer_triggered;
    forecast_value = '0;
    wait_cycles(200);
    checks++;
    if (early_loads < count_before + 2 || early_newer_triggered == newer_before) begin
      fail("slices older than the triggered target were not dispatched early");
    end

    // Keep the triggered slices with a low release floor and commit back to streaming
    $display("%s: streaming slices behind kept triggered slices", test_name);
    trig_st_floor <= '0;
    back = model_next_open_id + 3;
    expect_arm(back, set, REASON_NONE);
    count_before   = early_loads;
    blocked_before = early_older_blocked;
    while (id_before(model_next_open_id, back + set.depth + 2)) slide(1, 4000);
    wait_cycles(200);
    expect_equal("triggered slices kept", trig_slices_now, 1);
    expect_equal("early loads behind a kept triggered slice", early_loads, count_before);
    checks++;
    if (early_older_blocked == blocked_before) begin
      fail("the early rule was never held back by a kept triggered slice");
    end

    // Early dispatch returns in the cycle the last kept triggered slice is freed
    trig_st_floor <= '1;
    while (trig_slices_now) @(posedge clk);
    count_before = early_loads;
    slide(4, 2000);
    wait_quiet(60);
    checks++;
    if (early_loads < count_before + 2) begin
      fail("early dispatch did not return after the triggered epoch");
    end
    stop_run();
    wait_drained(20_000);
    forecast_model = 1'b0;
    page_percent   = 0;
    final_percent  = 0;
  endtask

  // Phase 7: core reset in mid-traffic, then a start in the first cycle after it
  task automatic phase_reset_mid_run();
    cfg_set_t set;
    $display("%s: reset in mid-traffic", test_name);
    set_traffic(70, 2, 60);
    set = make_set(50, 6, 24'h0F_FFFF, 2);
    start_run(32'h10, 48'h0, set);
    slide(6, 1000);
    push_item(0, 1'b1);
    wait_cycles($urandom_range(1, 6));
    reset_device(3);
    cfg_st_run   <= '{first_slice_id: 32'h20, start_time: 48'h400};
    cfg_st_set   <= set;
    cfg_st_start <= 1'b1;
    @(posedge clk);
    cfg_st_start <= 1'b0;
    wait_cycles(2);
    expect_equal("running after start following reset", st_cfg_status.running, 1);
    slide(10, 1000);
    stop_run();
    wait_drained(20_000);
  endtask

  // Phase 8: release floor of kept triggered slices across a streaming commit
  task automatic phase_held_release();
    cfg_set_t streaming;
    cfg_set_t triggered;
    slice_id_t oldest;
    tick_time_t need;
    int unsigned waited;
    $display("%s: kept triggered slices across a streaming commit", test_name);
    set_traffic(90, 2, 40);
    triggered = make_set(64, 4, 24'hFF_FFFF, 4);
    triggered.mode = MODE_TRIGGERED;
    triggered.trigger_before = trigger_ticks_t'(16);
    streaming = make_set(64, 4, 24'hFF_FFFF, 4);
    streaming.trigger_before = trigger_ticks_t'(700);
    trig_st_floor <= '0;
    start_run(32'h0000_7000, 48'h0000_0500_0000, triggered);
    wait_quiet(40);
    slide(6, 2000);
    wait_quiet(60);
    expect_equal("triggered slices kept under a zero floor", trig_slices_now, 1);

    // Arm the streaming set, whose own before must not count
    expect_arm(model_next_open_id + 2, streaming, REASON_NONE);
    wait_quiet(20);

    // Keep the oldest slice one tick short of its end plus 16
    oldest = model_next_release_id;
    need   = slice_end(oldest) + tick_time_t'(16);
    $display("%s: slice %0h is due at floor %0h", test_name, oldest, need);
    trig_st_floor <= need - 1;
    wait_cycles(200);
    expect_equal("release below the floor", model_next_release_id, oldest);

    // Release exactly that slice once the floor reaches it
    trig_st_floor <= need;
    waited = 0;
    while (model_next_release_id == oldest && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    expect_equal("release at the floor", model_next_release_id, oldest + 1);
    wait_cycles(200);
    expect_equal("releases at the floor", model_next_release_id, oldest + 1);

    // Free the rest and drain
    trig_st_floor <= '1;
    slide(4, 4000);
    stop_run();
    wait_drained(20_000);
  endtask

  `include "bw_tb_reset.svh"

  initial begin
    if (!$value$plusargs("TEST_NAME=%s", test_name)) begin
      test_name = "tb_slice_table";
    end
    errors = 0;
    checks = 0;
    edge_count = 0;
    arm_done_count = 0;
    records_seen = 0;
    releases_seen = 0;
    depth_closes = 0;
    stop_closes = 0;
    watermark_closes = 0;
    stale_requests = 0;
    stale_percent = 5;
    depth_hold_asked = 1'b0;
    held_depth_cycles = 0;
    watermark_percent = 0;
    multi_done_cycles = 0;
    same_cycle_refusals = 0;
    stop_cycle_opens = 0;
    tick_phase = 0;
    views_checked = 0;
    fmt_st_view_slot = '0;
    view_slot_last = '0;
    tbase_st_local_time = 48'h0000_0000_0100;
    trig_st_floor = '1;
    start_reset();
    cfg_st_start = 1'b0;
    cfg_st_stop = 1'b0;
    cfg_st_arm_valid = 1'b0;
    cfg_st_run = '0;
    cfg_st_set = '0;
    cfg_st_arm = '0;
    record_stall = 1'b0;
    lane_align = 1'b0;
    last_beat_own = 1'b1;
    late_beats = 0;
    chain_percent = 30;
    page_percent = 0;
    final_percent = 0;
    forecast_percent = 0;
    forecast_spread = 0;
    forecast_hold = 1'b0;
    forecast_model = 1'b0;
    forecast_value = '0;
    early_newer_triggered = 0;
    early_older_blocked = 0;
    early_records = 0;
    early_converted = 0;
    done_events = 0;
    early_expected_count = 0;
    cand_checked = 0;
    early_loads = 0;
    trunc_permille = 5;
    poison_percent = 10;
    flush_delay_max = 12;
    release_delay_max = 12;
    set_traffic(80, 2, 40);
    reset_models();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait_core_out_of_reset();

    phase_reset_values();
    phase_basic();
    phase_commit_sweep();
    phase_stop_sweep();
    phase_commit_rules();
    phase_slot_pressure();
    phase_drop_waiting();
    phase_early();
    phase_early_triggered();
    phase_random(4, 40);
    phase_reset_mid_run();
    phase_held_release();
    phase_catch_up();

    $display("%s: %0d records, %0d releases, %0d depth, %0d stop and %0d watermark closes",
             test_name, records_seen, releases_seen, depth_closes, stop_closes, watermark_closes);
    $display("%s: %0d slide requests from an old view ignored", test_name, stale_requests);
    $display("%s: %0d cycles with the router's close gate", test_name, held_depth_cycles);
    $display("%s: %0d slot views checked", test_name, views_checked);
    $display("%s: %0d early records, %0d turned ordinary, %0d done events, %0d candidates checked",
             test_name, early_records, early_converted, done_events, cand_checked);
    $display("%s: early rule met in %0d cycles, %0d of them with a newer triggered slice kept",
             test_name, early_expected_count, early_newer_triggered);
    $display("%s: early rule held back by an older triggered slice in %0d cycles", test_name,
             early_older_blocked);
    $display("%s: %0d last beats after their completion", test_name, late_beats);
    checks++;
    if (late_beats == 0) fail("no last beat came after its completion");
    checks++;
    if (early_records == 0 || early_converted == 0 || done_events == 0 || cand_checked == 0) begin
      fail("no early record, conversion, done event or candidate was seen");
    end
    checks++;
    if (views_checked == 0) fail("no slot view was checked");
    checks++;
    if (watermark_closes == 0 || stale_requests == 0) begin
      fail("no watermark close or no request from an old view");
    end
    $display("%s: %0d checks, %0d errors", test_name, checks, errors);
    if (errors == 0 && checks > 0 && bw_sva_pkg::failures == 0) begin
      $display("TEST PASSED: %s", test_name);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %s", test_name);
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "%s: watchdog expired after %0d cycles", test_name, WatchdogCycles);
  end

endmodule
