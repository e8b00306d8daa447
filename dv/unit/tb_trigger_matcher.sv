// Trigger matcher unit test

`timescale 1ns / 1ps

module tb_trigger_matcher;
  import bw_pkg::*;

  localparam real ClockPeriod = 1.667;
  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned NoEdge = 32'hFFFF_FFFF;
  localparam int unsigned JudgeDelay = 4;
  localparam int unsigned StopMargin = 3;

  // What the model knows of one slice
  typedef struct {
    tick_time_t start;
    epoch_t epoch;
    cfg_set_t set;
    link_mask_t chain_mask;
    logic truncated;
    int unsigned close_edge;
    logic closed;
    logic complete;
    logic released;
    trigger_ticks_t before_max;
    int unsigned readers;
  } slice_model_t;

  typedef enum {
    OUT_PENDING,
    OUT_LATE,
    OUT_OVERFLOW,
    OUT_IGNORED,
    OUT_ACCEPTED
  } outcome_e;

  typedef struct {
    int unsigned arrival;
    tick_time_t trigger_time;
    logic negative;
    tick_time_t horizon;
    outcome_e outcome;
    logic handed;
    logic holds_entry;
  } trigger_model_t;

  typedef struct {
    rec_t rec;
    slice_id_t first;
  } event_model_t;

  // Clock, reset and local time
  logic clk;
  logic rst_n;
  logic unit_rst_n;
  int unsigned edge_count;
  tick_time_t model_time;
  int unsigned model_phase;
  tick_time_t model_horizon;
  int unsigned horizon_hold;
  tick_time_t last_sent;

  // Device ports
  logic tim_valid;
  logic tim_kind;
  timestamp_t tim_timestamp;
  logic cfg_tbase_load;
  tick_time_t cfg_tbase_time;
  tick_time_t tbase_local_time;
  logic tbase_tick;
  logic tbase_trig_valid;
  tick_time_t tbase_trig_time;
  logic tbase_trig_negative;
  logic [TriggerLatencyW-1:0] cfg_trig_latency;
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
  win_open_t st_rtr_open;
  logic st_rtr_close_valid;
  slot_t st_rtr_close_slot;
  link_mask_t st_rtr_next_mask;
  logic st_rtr_started;
  logic st_rtr_running;
  tick_time_t st_rtr_run_start_time;
  logic rtr_st_beyond;
  logic rtr_st_far;
  logic rtr_st_depth_hold = 1'b0;
  window_tag_t st_rtr_window_tag;
  window_tag_t rtr_st_beyond_tag;
  logic pa_st_chain_valid;
  slot_t pa_st_chain_slot;
  link_t pa_st_chain_link;
  logic pa_st_trunc_valid;
  slot_t pa_st_trunc_slot;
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
  slot_view_t [NumUplinks-1:0] st_fmt_view;
  logic st_mon_latency_valid;
  logic [31:0] st_mon_latency_ticks;
  tick_time_t tbase_st_local_time;
  logic rtr_st_open_ready;
  logic rtr_st_close_ready;
  logic st_wm_run_start;
  logic st_wm_running;
  logic st_wm_oldest_valid;
  wm_slice_t st_wm_oldest;
  logic wm_st_close_valid;
  slice_id_t wm_st_close_id;
  link_mask_t wm_st_dead_mask;
  logic adm_st_overload;
  logic adm_st_force;
  logic st_adm_active;
  cfg_set_t st_adm_set;
  link_mask_t st_rtr_armed_mask;
  slot_count_t st_adm_free_slots;
  logic st_adm_drainable;
  logic st_adm_truncated;
  logic st_adm_forced;
  logic st_rtr_drop_waiting;
  logic rtr_st_drop_busy;
  logic rtr_st_drop_valid;
  tick_time_t rtr_st_drop_time;
  slot_t [NumUplinks-1:0] fmt_st_view_slot;

  // Environment settings
  int unsigned front_lag;
  int unsigned flush_delay_max;
  int unsigned lane_max_cycles;
  int unsigned ready_percent;
  int unsigned trunc_percent;
  bit window_frozen;

  // Run model
  slice_model_t slices[slice_id_t];
  bit model_running;
  bit model_started;
  slice_id_t model_first_id;
  slice_id_t model_next_id;
  slice_id_t model_release_id;
  tick_time_t model_run_start;
  cfg_set_t model_set;
  epoch_t model_epoch;
  slice_id_t armed_target[$];
  cfg_set_t armed_set[$];
  int unsigned stop_edge;
  slice_id_t window[$];

  // Trigger model
  trigger_model_t triggers[$];
  int unsigned resolved_index;
  event_model_t expected_events[$];
  slice_id_t next_event_id;
  bit overflow_flag;
  int unsigned overflow_edges[$];
  bit handed_last_edge;
  bit freed_by_ignore;
  bit judged_ignore;
  int unsigned ignore_credits;
  bit event_valid_last;
  int unsigned count_expected[4];
  int unsigned count_seen[4];

  // Environment queues
  slice_id_t flush_queue[$];
  int unsigned flush_due[$];
  slot_t rel_done_slot[$];
  int unsigned rel_done_due[$];
  bit [NumUplinks-1:0] lane_busy;
  rec_t lane_rec[NumUplinks];
  epoch_t lane_epoch[NumUplinks];
  epoch_t event_epoch[slice_id_t];
  epoch_t model_emitted_epoch;
  int unsigned completions_pending;
  int unsigned emitted_checks;
  int unsigned epoch_straddles_done;
  int unsigned lane_finish[NumUplinks];
  slice_id_t chain_pending[$];

  // Results
  int unsigned errors;
  int unsigned checks;
  int unsigned events_seen;
  int unsigned clipped_seen;
  int unsigned multi_slice_seen;
  int unsigned releases_checked;
  int unsigned free_drops;
  int unsigned free_refills;
  int unsigned full_lates;
  int unsigned full_streaming_drops;
  int unsigned free_streaming_drops;
  int unsigned ignore_free_drops;
  string test_name;

  bw_timebase u_timebase (
      .clk(clk),
      .rst_n(rst_n),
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

  bw_trigger_matcher u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .tbase_trig_valid(tbase_trig_valid),
      .tbase_trig_time(tbase_trig_time),
      .tbase_trig_negative(tbase_trig_negative),
      .tbase_local_time(tbase_local_time),
      .cfg_trig_latency(cfg_trig_latency),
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

  // Run the table without watermark, admission or lane views
  assign tbase_st_local_time = tbase_local_time;
  assign rtr_st_open_ready = 1'b1;
  assign rtr_st_close_ready = 1'b1;
  assign wm_st_close_valid = 1'b0;
  assign wm_st_close_id = '0;
  assign wm_st_dead_mask = '0;
  assign adm_st_overload = 1'b0;
  assign adm_st_force = 1'b0;
  assign rtr_st_drop_busy = 1'b0;
  assign rtr_st_drop_valid = 1'b0;
  assign rtr_st_drop_time = '0;
  assign fmt_st_view_slot = '0;

  `include "bw_slice_table_instance.svh"

  // Follow the reset stage inside each unit. The units leave reset ResetStages edges after rst_n
  // rises, so the models start on that edge.
  bw_reset_stage_model unit_reset_model (
      .clk        (clk),
      .rst_n      (rst_n),
      .stage      (),
      .local_rst_n(unit_rst_n)
  );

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
    if (actual != expected) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, actual, expected));
  endfunction

  function automatic bit id_before(slice_id_t a, slice_id_t b);
    slice_id_t distance;
    distance = a - b;
    return distance[SliceIdW-1];
  endfunction

  function automatic tick_time_t slice_end(slice_id_t id);
    return slices[id].start + tick_time_t'(slices[id].set.slice_ticks);
  endfunction

  function automatic cfg_set_t make_set(int unsigned ticks, int unsigned depth, mode_e mode,
                                        int unsigned before_ticks, int unsigned after_ticks);
    cfg_set_t set;
    set = '0;
    set.slice_ticks = slice_ticks_t'(ticks);
    set.depth = depth_t'(depth);
    set.link_mask = link_mask_t'($urandom) | 24'h1;
    set.mode = mode;
    set.trigger_before = trigger_ticks_t'(before_ticks);
    set.trigger_after = trigger_ticks_t'(after_ticks);
    set.uplinks = ($urandom_range(0, 1) == 0) ? 3'd2 : 3'd4;
    set.high = page_count_t'(6144);
    set.low = page_count_t'(4096);
    return set;
  endfunction

  // Extend a 24-bit timestamp to the value nearest local time
  function automatic tick_time_t extend(timestamp_t stamp, tick_time_t now, output logic negative);
    logic signed [TimestampW-1:0] difference;
    logic signed [TimeW:0] sum;
    difference = $signed(stamp - now[TimestampW-1:0]);
    sum = $signed({1'b0, now}) + (TimeW + 1)'(difference);
    negative = sum[TimeW];
    return sum[TimeW-1:0];
  endfunction

  function automatic void reset_models();
    slices.delete();
    event_epoch.delete();
    model_emitted_epoch = '0;
    completions_pending = 0;
    model_running = 1'b0;
    model_started = 1'b0;
    armed_target.delete();
    armed_set.delete();
    stop_edge = NoEdge;
    window.delete();
    triggers.delete();
    resolved_index = 0;
    expected_events.delete();
    next_event_id = '0;
    overflow_flag = 1'b0;
    overflow_edges.delete();
    handed_last_edge = 1'b0;
    freed_by_ignore = 1'b0;
    ignore_credits = 0;
    event_valid_last = 1'b0;
    foreach (count_expected[kind]) count_expected[kind] = 0;
    foreach (count_seen[kind]) count_seen[kind] = 0;
    flush_queue.delete();
    flush_due.delete();
    rel_done_slot.delete();
    rel_done_due.delete();
    lane_busy = '0;
    chain_pending.delete();
    model_horizon = '0;
    horizon_hold = 0;
  endfunction

  // Local time and horizon as the specification gives them
  function automatic void advance_time();
    logic [TimeW:0] difference;
    if (cfg_tbase_load) begin
      model_time  = cfg_tbase_time;
      model_phase = 0;
    end else if (model_phase == CyclesPerTick - 1) begin
      model_time  = model_time + 1'b1;
      model_phase = 0;
    end else begin
      model_phase++;
    end
  endfunction

  function automatic void update_horizon();
    logic [TimeW:0] difference;
    difference = {1'b0, model_time} - (TimeW + 1)'(cfg_trig_latency);
    if (!difference[TimeW] && difference[TimeW-1:0] > model_horizon) begin
      model_horizon = difference[TimeW-1:0];
    end
  endfunction

  // Lowest T any pending or later trigger may hold
  function automatic tick_time_t model_floor();
    tick_time_t floor;
    floor = model_horizon;
    foreach (triggers[index]) begin
      if (!triggers[index].handed && !triggers[index].negative &&
          triggers[index].trigger_time >= triggers[index].horizon &&
          (triggers[index].outcome == OUT_PENDING || triggers[index].outcome == OUT_ACCEPTED)) begin
        if (triggers[index].trigger_time < floor) floor = triggers[index].trigger_time;
      end
    end
    return floor;
  endfunction

  // Run control as the table samples it
  function automatic void observe_run_control();
    if (cfg_st_start && !model_running && !(model_started && stop_edge != NoEdge &&
                                            !st_cfg_status.drained)) begin
      slices.delete();
      window.delete();
      model_running = 1'b1;
      model_started = 1'b1;
      model_first_id = cfg_st_run.first_slice_id;
      model_next_id = cfg_st_run.first_slice_id;
      model_release_id = cfg_st_run.first_slice_id;
      model_run_start = cfg_st_run.start_time;
      model_set = cfg_st_set;
      model_epoch = '0;
      armed_target.delete();
      armed_set.delete();
      stop_edge = NoEdge;
      next_event_id = '0;
      event_epoch.delete();
      model_emitted_epoch = '0;
      overflow_flag = 1'b0;
      overflow_edges.delete();
      model_horizon = '0;
      horizon_hold = 1;
      last_sent = '0;
    end else if (cfg_st_stop && model_running) begin
      model_running = 1'b0;
      stop_edge = edge_count;
      if (armed_target.size() != 0 && !(st_rtr_open_valid &&
                                        st_rtr_open.slice_id == armed_target[0])) begin
        armed_target.delete();
        armed_set.delete();
      end
    end
    if (st_cfg_arm_done && st_cfg_arm_accepted) begin
      armed_target.push_back(cfg_st_arm.target);
      armed_set.push_back(cfg_st_arm.set);
      if (cfg_st_arm.set.mode == MODE_TRIGGERED) begin
        foreach (slices[id]) begin
          if (!slices[id].released && cfg_st_arm.set.trigger_before > slices[id].before_max) begin
            slices[id].before_max = cfg_st_arm.set.trigger_before;
          end
        end
      end
    end
  endfunction

  // Opens and closes, with the set each slice opens with
  function automatic void observe_window();
    slice_model_t slice;
    slice_id_t id;
    if (st_rtr_open_valid) begin
      id = model_next_id;
      if (armed_target.size() != 0 && armed_target[0] == id) begin
        model_set = armed_set.pop_front();
        void'(armed_target.pop_front());
        model_epoch++;
      end
      expect_equal("open ID", st_rtr_open.slice_id, id);
      expect_equal("open ticks", st_rtr_open.ticks, model_set.slice_ticks);
      if (window.size() == 0 && id == model_first_id) begin
        expect_equal("first start", st_rtr_open.start, model_run_start);
      end else begin
        expect_equal("open start", st_rtr_open.start, slice_end(id - 1));
      end
      slice = '{start: st_rtr_open.start, epoch: model_epoch, set: model_set, chain_mask: '0,
                truncated: 1'b0, close_edge: NoEdge, closed: 1'b0, complete: 1'b0,
                released: 1'b0, before_max: '0, readers: 0};
      if (model_set.mode == MODE_TRIGGERED) begin
        foreach (slices[other]) begin
          if (!slices[other].released && model_set.trigger_before > slices[other].before_max) begin
            slices[other].before_max = model_set.trigger_before;
          end
        end
        slice.before_max = model_set.trigger_before;
      end
      slices[id] = slice;
      window.push_back(id);
      model_next_id = id + 1;
    end
    if (st_rtr_close_valid) begin
      id = window.pop_front();
      expect_equal("close slot", st_rtr_close_slot, id[SlotW-1:0]);
      slices[id].closed = 1'b1;
      slices[id].close_edge = edge_count;
      chain_pending.push_back(id);
    end
  endfunction

  // Judge each trigger as the specification says, in arrival order
  function automatic void judge_triggers();
    int unsigned pending;
    bit expect_late;
    bit expect_overflow;
    bit handover;
    bit ignore_free;
    expect_late = 1'b0;
    expect_overflow = 1'b0;
    ignore_free = trig_mon_events.ignored && !judged_now();
    handover = (trig_st_ev_valid && st_trig_ev_ready) || ignore_free;
    judged_ignore = 1'b0;
    pending = 0;
    foreach (triggers[index]) begin
      if ((triggers[index].outcome == OUT_PENDING || triggers[index].holds_entry ||
           (triggers[index].outcome == OUT_ACCEPTED && !triggers[index].handed)) &&
          triggers[index].arrival + JudgeDelay < edge_count) begin
        pending++;
      end
    end
    foreach (triggers[index]) begin
      if (triggers[index].arrival + JudgeDelay == edge_count) begin
        if (!model_running) begin
          triggers[index].outcome = OUT_IGNORED;
          judged_ignore = 1'b1;
        end else if (triggers[index].negative ||
                     triggers[index].trigger_time < triggers[index].horizon) begin
          triggers[index].outcome = OUT_LATE;
        end else if (pending >= PendingTriggers) begin
          triggers[index].outcome = OUT_OVERFLOW;
          overflow_edges.push_back(edge_count);
        end
        if (triggers[index].outcome != OUT_PENDING) begin
          count_expected[triggers[index].outcome - OUT_LATE]++;
        end
        expect_late = triggers[index].outcome == OUT_LATE;
        expect_overflow = triggers[index].outcome == OUT_OVERFLOW;

        // Note the cases where the judgement meets a full queue or an entry leaving it
        if (pending >= PendingTriggers && expect_late) full_lates++;
        if (expect_overflow && in_streaming_slice(triggers[index].trigger_time)) begin
          if (handover) free_streaming_drops++;
          else full_streaming_drops++;
        end else if (expect_overflow && handover) begin
          free_drops++;
        end
        if (expect_overflow && ignore_free) ignore_free_drops++;
        if (pending == PendingTriggers - 1 && triggers[index].outcome == OUT_PENDING &&
            handed_last_edge) begin
          free_refills++;
        end
      end
    end

    // The judgement is seen at the edge it is made, so the outcome pulses must match exactly
    expect_equal("late pulse", trig_mon_events.late, expect_late);
    expect_equal("overflow pulse", trig_mon_events.overflowed, expect_overflow);
    handed_last_edge = handover;

    // An ignored pulse that is not a judgement marks the cycle a resolved trigger leaves the
    // queue. The specification leaves that cycle to the block, so the model takes it from the
    // pulse, after this edge's judgement.
    freed_by_ignore = 1'b0;
    if (trig_mon_events.ignored && !judged_ignore) begin
      freed_by_ignore = 1'b1;
      ignore_credits++;
      release_ignored();
    end
  endfunction

  // Resolve a trigger as ignored. It keeps its queue entry until the block shows the resolution.
  function automatic void resolve_ignored(int unsigned position);
    triggers[position].outcome = OUT_IGNORED;
    triggers[position].holds_entry = 1'b1;
    count_expected[OUT_IGNORED - OUT_LATE]++;
    release_ignored();
  endfunction

  function automatic void release_ignored();
    foreach (triggers[index]) begin
      if (ignore_credits != 0 && triggers[index].holds_entry) begin
        triggers[index].holds_entry = 1'b0;
        ignore_credits--;
      end
    end
  endfunction

  // A trigger is judged at this edge while no run is running, so an ignored pulse now is its own
  function automatic bit judged_now();
    if (model_running) return 1'b0;
    foreach (triggers[index]) begin
      if (triggers[index].arrival + JudgeDelay == edge_count) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A trigger whose T lies in an opened slice of a streaming epoch, or at or after an armed
  // streaming set's target
  function automatic bit in_streaming_slice(tick_time_t trigger_time);
    foreach (slices[id]) begin
      if (trigger_time >= slices[id].start && trigger_time < slice_end(id)) begin
        return slices[id].set.mode == MODE_STREAMING;
      end
    end
    return armed_set.size() != 0 && armed_set[0].mode == MODE_STREAMING &&
        window.size() != 0 && trigger_time >= slice_end(window[$]);
  endfunction

  // Triggers resolve one at a time in arrival order, so one that is ignored still waits for
  // every older accepted trigger to be handed over
  function automatic bit older_unhanded(int unsigned position);
    for (int unsigned index = 0; index < position; index++) begin
      if (triggers[index].outcome == OUT_ACCEPTED && !triggers[index].handed) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Resolve the oldest queued trigger once the slices it needs are known
  function automatic void resolve_triggers();
    trigger_model_t trigger;
    slice_id_t holder;
    slice_id_t first;
    slice_id_t last;
    tick_time_t window_start;
    tick_time_t window_end;
    event_model_t expected;
    bit found;
    bit clipped;
    forever begin
      while (resolved_index < triggers.size() &&
             (triggers[resolved_index].outcome != OUT_PENDING ||
              triggers[resolved_index].arrival + JudgeDelay > edge_count)) begin
        if (triggers[resolved_index].arrival + JudgeDelay > edge_count) return;
        resolved_index++;
      end
      if (resolved_index >= triggers.size()) return;
      trigger = triggers[resolved_index];

      // Find the slice that holds T
      found = 1'b0;
      if (trigger.trigger_time < model_run_start) begin
        if (older_unhanded(resolved_index)) return;
        resolve_ignored(resolved_index);
        continue;
      end
      foreach (slices[id]) begin
        if (!found && trigger.trigger_time >= slices[id].start &&
            trigger.trigger_time < slice_end(id)) begin
          holder = id;
          found  = 1'b1;
        end
      end
      if (!found) begin
        if (model_running || edge_count < stop_edge + StopMargin) return;
        if (older_unhanded(resolved_index)) return;
        resolve_ignored(resolved_index);
        continue;
      end
      if (slices[holder].set.mode == MODE_STREAMING) begin
        if (older_unhanded(resolved_index)) return;
        resolve_ignored(resolved_index);
        continue;
      end

      // Walk back to the first covered slice
      clipped = 1'b0;
      window_start = trigger.trigger_time - tick_time_t'(slices[holder].set.trigger_before);
      if (trigger.trigger_time < tick_time_t'(slices[holder].set.trigger_before)) begin
        window_start = '0;
      end
      first = holder;
      while (window_start < slices[first].start) begin
        if (!slices.exists(first - 1) || slices[first-1].set.mode == MODE_STREAMING ||
            first == model_first_id) begin
          window_start = slices[first].start;
          clipped = 1'b1;
        end else begin
          first = first - 1;
        end
      end

      // Walk forward to the last, waiting for slices still to open
      window_end = trigger.trigger_time + tick_time_t'(slices[holder].set.trigger_after);
      last = holder;
      while (window_end >= slice_end(last)) begin
        if (!slices.exists(last + 1)) begin
          if (model_running || edge_count < stop_edge + StopMargin) return;
          window_end = slice_end(last) - 1;
          clipped = 1'b1;
        end else if (slices[last+1].set.mode == MODE_STREAMING) begin
          window_end = slice_end(last) - 1;
          clipped = 1'b1;
        end else begin
          last = last + 1;
        end
      end

      triggers[resolved_index].outcome = OUT_ACCEPTED;
      count_expected[OUT_ACCEPTED - OUT_LATE]++;
      expected.rec = '0;
      expected.rec.is_event = 1'b1;
      expected.rec.slot = first[SlotW-1:0];
      expected.rec.slot_count = slot_count_t'(last - first + 1);
      expected.rec.slice_id = 'x;
      expected.rec.epoch = slices[holder].epoch;
      expected.rec.start = window_start;
      expected.rec.ticks = slice_ticks_t'(window_end - window_start + 1);
      expected.rec.trigger_before = slices[holder].set.trigger_before;
      expected.rec.mode = MODE_TRIGGERED;
      expected.rec.uplinks = slices[holder].set.uplinks;
      expected.rec.link_mask = slices[holder].set.link_mask;
      expected.rec.flags.clipped = clipped;
      expected.first = first;
      expected_events.push_back(expected);
    end
  endfunction

  // An event formed at the last edge carries the overflows judged before that edge
  function automatic void observe_event_formed();
    if (trig_st_ev_valid && !event_valid_last) begin
      overflow_flag = 1'b0;
      while (overflow_edges.size() != 0 && overflow_edges[0] + 2 <= edge_count) begin
        overflow_flag = 1'b1;
        void'(overflow_edges.pop_front());
      end
    end
    event_valid_last = trig_st_ev_valid;
  endfunction

  // Events as the table loads them
  function automatic void check_event_handover();
    event_model_t expected;
    rec_t actual;
    int unsigned index;
    bit either;
    if (!(trig_st_ev_valid && st_trig_ev_ready)) return;
    actual = trig_st_ev;
    events_seen++;
    if (expected_events.size() == 0) begin
      fail($sformatf("unexpected event at slot %0d start %0h", actual.slot, actual.start));
      return;
    end
    expected = expected_events.pop_front();
    expected.rec.slice_id = next_event_id;
    event_epoch[next_event_id] = expected.rec.epoch;
    expected.rec.flags.trigger_overflow = overflow_flag;
    either = 1'b0;
    for (slice_id_t id = expected.first; id != expected.first + expected.rec.slot_count; id++) begin
      expected.rec.chain_mask |= slices[id].chain_mask;
      expected.rec.flags.truncated |= slices[id].truncated;
      checks++;
      if (!slices[id].complete) fail($sformatf("event covers slice %0h before it is complete", id));
      slices[id].readers++;
      if (slices[id].close_edge + StopMargin >= stop_edge &&
          slices[id].close_edge <= stop_edge + StopMargin) begin
        either = 1'b1;
      end else if (slices[id].close_edge < stop_edge) begin
        expected.rec.flags.closed_by_depth = 1'b1;
      end else begin
        expected.rec.flags.run_stop = 1'b1;
      end
    end
    if (either) begin
      expected.rec.flags.closed_by_depth = actual.flags.closed_by_depth;
      expected.rec.flags.run_stop = actual.flags.run_stop;
    end
    expect_equal("event", actual, expected.rec);
    if (actual != expected.rec) begin
      $display("%s: seen     %p", test_name, actual);
      $display("%s: expected %p", test_name, expected.rec);
    end
    if (actual.flags.clipped) clipped_seen++;
    if (actual.slot_count > 1) multi_slice_seen++;
    next_event_id++;
    index = 0;
    foreach (triggers[position]) begin
      if (triggers[position].outcome == OUT_ACCEPTED && !triggers[position].handed && index == 0) begin
        triggers[position].handed = 1'b1;
        index = 1;
      end
    end
  endfunction

  // Map an event's first slot back to its slice ID
  function automatic slice_id_t first_id_of(rec_t rec);
    foreach (slices[id]) begin
      if (id[SlotW-1:0] == rec.slot && !slices[id].released) return id;
    end
    return '0;
  endfunction

  function automatic bit epoch_before(epoch_t a, epoch_t b);
    epoch_t distance;
    distance = a - b;
    return distance[EpochW-1];
  endfunction

  // Once every completion has been measured, EPOCH[31:16] holds the newest record epoch
  function automatic void check_emitted_epoch();
    if (!st_mon_latency_valid) return;
    checks++;
    if (completions_pending == 0) begin
      fail("latency result with no lane completion");
      return;
    end
    completions_pending--;
    if (completions_pending == 0) begin
      emitted_checks++;
      expect_equal("emitted epoch", st_cfg_status.emitted_epoch, model_emitted_epoch);
    end
  endfunction

  // Records to the lanes, and releases against readers and the triggered hold
  function automatic void check_records_and_releases();
    slice_id_t id;
    if (st_us_rec_valid && us_st_rec_ready) begin
      int unsigned lane;
      lane = taken_lane();
      lane_busy[lane] = 1'b1;
      lane_rec[lane] = st_us_rec;
      lane_finish[lane] = edge_count + $urandom_range(4, lane_max_cycles);

      // Take the epoch the record should carry from the model: the slice's own, or for an
      // event that of the slice holding T
      if (st_us_rec.is_event) begin
        lane_epoch[lane] = event_epoch.exists(st_us_rec.slice_id) ?
            event_epoch[st_us_rec.slice_id] : model_emitted_epoch;
      end else begin
        lane_epoch[lane] = slices.exists(st_us_rec.slice_id) ?
            slices[st_us_rec.slice_id].epoch : model_emitted_epoch;
      end
      if (!st_us_rec.is_event) begin
        id = st_us_rec.slice_id;
        checks++;
        if (!slices.exists(id) || slices[id].set.mode != MODE_STREAMING) begin
          fail($sformatf("slice record for slice %0h, which is not streaming", id));
        end else begin
          slices[id].readers++;
        end
      end
    end
    if (st_bm_rel_valid && bm_st_rel_ready) begin
      id = model_release_id;
      releases_checked++;
      expect_equal("release slot", st_bm_rel.slot, id[SlotW-1:0]);
      checks++;
      if (slices[id].readers != 0) fail($sformatf("slice %0h released with readers", id));
      if (slices[id].set.mode == MODE_TRIGGERED && !(stop_edge != NoEdge &&
                                                    resolved_all())) begin
        checks++;
        if (model_floor() < slice_end(id) + tick_time_t'(slices[id].before_max)) begin
          fail($sformatf("slice %0h released with floor %0h below end %0h plus before %0d", id,
                         model_floor(), slice_end(id), slices[id].before_max));
        end
      end
      slices[id].released = 1'b1;
      model_release_id = id + 1;
      rel_done_slot.push_back(st_bm_rel.slot);
      rel_done_due.push_back(edge_count + $urandom_range(2, 12));
    end
  endfunction

  function automatic bit resolved_all();
    foreach (triggers[index]) begin
      if (triggers[index].outcome == OUT_PENDING) return 1'b0;
      if (triggers[index].outcome == OUT_ACCEPTED && !triggers[index].handed) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void count_outcomes();
    if (trig_mon_events.late) count_seen[0]++;
    if (trig_mon_events.overflowed) count_seen[1]++;
    if (trig_mon_events.ignored) count_seen[2]++;
    if (trig_mon_events.accepted) count_seen[3]++;
  endfunction

  // Drives for the next cycle
  function automatic void drive_environment();
    slice_id_t id;
    link_t link;
    tick_time_t newest_end;

    // Slide when local time has passed the newest open slice by the front-end lag, tagged with
    // the window view in force now. A request formed as an open is taken carries the old tag and
    // is ignored, as the router's would be.
    newest_end = (window.size() != 0) ? slice_end(window[$]) : '0;
    rtr_st_beyond <= !window_frozen && (window.size() != 0) &&
        (model_time >= newest_end + tick_time_t'(front_lag));
    rtr_st_beyond_tag <= st_rtr_window_tag;
    rtr_st_far <= 1'b0;

    // Report chains, sometimes a truncation, then flush in close order
    pa_st_chain_valid <= 1'b0;
    pa_st_trunc_valid <= 1'b0;
    if (chain_pending.size() != 0) begin
      id = chain_pending.pop_front();
      pa_st_chain_valid <= 1'b1;
      pa_st_chain_slot <= id[SlotW-1:0];
      link = link_t'($urandom_range(0, NumLinks - 1));
      pa_st_chain_link <= link;
      slices[id].chain_mask[link] = 1'b1;
      if ($urandom_range(0, 99) < trunc_percent) begin
        pa_st_trunc_valid <= 1'b1;
        pa_st_trunc_slot  <= id[SlotW-1:0];
        slices[id].truncated = 1'b1;
      end
      flush_queue.push_back(id);
      flush_due.push_back(edge_count + $urandom_range(2, flush_delay_max));
    end
    bm_st_flush_valid <= 1'b0;
    if (flush_queue.size() != 0 && flush_due[0] <= edge_count) begin
      id = flush_queue.pop_front();
      void'(flush_due.pop_front());
      bm_st_flush_valid <= 1'b1;
      bm_st_flush_slot  <= id[SlotW-1:0];
      slices[id].complete = 1'b1;
    end

    // Release engine
    bm_st_rel_ready <= ($urandom_range(0, 99) < ready_percent);
    bm_st_rel_done_valid <= 1'b0;
    if (rel_done_slot.size() != 0 && rel_done_due[0] <= edge_count) begin
      bm_st_rel_done_valid <= 1'b1;
      bm_st_rel_done_slot  <= rel_done_slot.pop_front();
      void'(rel_done_due.pop_front());
    end

    // Lanes finish and drop one reader from each covered slice
    for (int lane = 0; lane < NumUplinks; lane++) begin
      fmt_st_done_valid[lane] <= 1'b0;
      if (lane_busy[lane] && lane_finish[lane] <= edge_count) begin
        lane_done_t done;
        slice_id_t first;
        done = '0;
        done.is_event = lane_rec[lane].is_event;
        done.slot = lane_rec[lane].slot;
        done.slot_count = lane_rec[lane].slot_count;
        fmt_st_done_valid[lane] <= 1'b1;
        fmt_st_done[lane] <= done;
        first = lane_rec[lane].is_event ? first_id_of(lane_rec[lane]) : lane_rec[lane].slice_id;
        for (int count = 0; count < lane_rec[lane].slot_count; count++) begin
          slices[first+count].readers--;
        end
        if (lane_rec[lane].is_event && slices.exists(first) &&
            lane_epoch[lane] != slices[first].epoch) begin
          epoch_straddles_done++;
        end
        if (!epoch_before(lane_epoch[lane], model_emitted_epoch)) begin
          model_emitted_epoch = lane_epoch[lane];
        end
        completions_pending++;
        lane_busy[lane] = 1'b0;
      end
    end
    us_st_rec_ready <= (lane_busy != '1) && ($urandom_range(0, 99) < ready_percent);
    lane_offer <= idle_lane_offer();
  endfunction

  // Model and checks on the values the device samples at this edge
  always @(posedge clk) begin
    edge_count++;
    if (!unit_rst_n) begin
      reset_models();
      rtr_st_beyond <= 1'b0;
      rtr_st_far <= 1'b0;
      rtr_st_beyond_tag <= '0;
      pa_st_chain_valid <= 1'b0;
      pa_st_trunc_valid <= 1'b0;
      bm_st_flush_valid <= 1'b0;
      bm_st_rel_ready <= 1'b0;
      bm_st_rel_done_valid <= 1'b0;
      us_st_rec_ready <= 1'b0;
      lane_offer <= '0;
      fmt_st_done_valid <= '0;
    end else begin
      expect_equal("local time", tbase_local_time, model_time);
      if (horizon_hold == 0) update_horizon();
      observe_trigger();
      judge_triggers();
      observe_run_control();
      observe_window();
      count_outcomes();
      resolve_triggers();
      observe_event_formed();
      check_event_handover();
      check_records_and_releases();
      check_emitted_epoch();
      drive_environment();
    end
    if (!unit_rst_n) begin
      model_time  = '0;
      model_phase = 0;
    end else begin
      advance_time();
    end
    if (horizon_hold != 0) horizon_hold--;
  end

  // Sequence helpers
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic start_run(slice_id_t first_id, tick_time_t start_time, cfg_set_t set);
    @(posedge clk);
    cfg_st_run <= '{first_slice_id: first_id, start_time: start_time};
    cfg_st_set <= set;
    cfg_st_start <= 1'b1;
    cfg_tbase_load <= 1'b1;
    cfg_tbase_time <= start_time;
    @(posedge clk);
    cfg_st_start   <= 1'b0;
    cfg_tbase_load <= 1'b0;
  endtask

  task automatic stop_run();
    @(posedge clk);
    cfg_st_stop <= 1'b1;
    @(posedge clk);
    cfg_st_stop <= 1'b0;
  endtask

  task automatic arm(slice_id_t target, cfg_set_t set);
    @(posedge clk);
    cfg_st_arm_valid <= 1'b1;
    cfg_st_arm <= '{target: target, set: set};
    @(posedge clk);
    cfg_st_arm_valid <= 1'b0;
    wait_cycles(3);
  endtask

  // Present a TRIGGER message for one cycle
  task automatic send_trigger(tick_time_t trigger_time);
    if (trigger_time > last_sent) last_sent = trigger_time;
    @(posedge clk);
    tim_valid <= 1'b1;
    tim_kind <= 1'b1;
    tim_timestamp <= trigger_time[TimestampW-1:0];
    @(posedge clk);
    tim_valid <= 1'b0;
  endtask

  // Present one TRIGGER message in each of the next cycles, all at one time, until the count is
  // reached or, with a nonzero limit, that many cycles after an entry first leaves the queue
  task automatic send_stream(tick_time_t trigger_time, int unsigned count, int unsigned after_handover);
    int unsigned sent;
    int unsigned countdown;
    bit counting;
    if (trigger_time > last_sent) last_sent = trigger_time;
    sent = 0;
    counting = 1'b0;
    countdown = after_handover;
    @(posedge clk);
    while (sent < count && !(counting && countdown == 0)) begin
      tim_valid <= 1'b1;
      tim_kind <= 1'b1;
      tim_timestamp <= trigger_time[TimestampW-1:0];
      sent++;
      @(posedge clk);
      if (after_handover != 0 && ((trig_st_ev_valid && st_trig_ev_ready) ||
                                  trig_mon_events.ignored)) begin
        counting = 1'b1;
      end
      if (counting && countdown != 0) countdown--;
    end
    tim_valid <= 1'b0;
  endtask

  // Note a trigger in the cycle the timebase takes it
  function automatic void observe_trigger();
    trigger_model_t trigger;
    if (!(tim_valid && tim_kind)) return;
    trigger.arrival = edge_count;
    trigger.trigger_time = extend(tim_timestamp, model_time, trigger.negative);
    trigger.horizon = model_horizon;
    trigger.outcome = OUT_PENDING;
    trigger.handed = 1'b0;
    trigger.holds_entry = 1'b0;
    triggers.push_back(trigger);
  endfunction

  function automatic int unsigned pending_count();
    int unsigned pending;
    pending = 0;
    foreach (triggers[index]) begin
      if (triggers[index].outcome == OUT_PENDING || triggers[index].holds_entry ||
          (triggers[index].outcome == OUT_ACCEPTED && !triggers[index].handed)) begin
        pending++;
      end
    end
    return pending;
  endfunction

  // Send a trigger this many ticks behind local time, keeping the stream in time order
  task automatic trigger_behind(int unsigned ticks);
    tick_time_t trigger_time;
    trigger_time = model_time - tick_time_t'(ticks);
    if (trigger_time < last_sent) trigger_time = last_sent;
    last_sent = trigger_time;
    send_trigger(trigger_time);
  endtask

  task automatic wait_time(tick_time_t target);
    while (model_time < target) @(posedge clk);
  endtask

  task automatic wait_drained(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!st_cfg_status.drained && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (!st_cfg_status.drained) fail("run did not drain");
  endtask

  // Compare the outcome counts and make sure every event came out
  task automatic settle(string phase);
    wait_cycles(20);
    checks++;
    if (expected_events.size() != 0) begin
      fail($sformatf("%s: %0d expected events never came", phase, expected_events.size()));
      expected_events.delete();
    end
    expect_equal({phase, ": late count"}, count_seen[0], count_expected[0]);
    expect_equal({phase, ": overflow count"}, count_seen[1], count_expected[1]);
    expect_equal({phase, ": ignored count"}, count_seen[2], count_expected[2]);
    expect_equal({phase, ": accepted count"}, count_seen[3], count_expected[3]);
    expect_equal({phase, ": ignored pulses without a resolved trigger"}, ignore_credits, 0);
    foreach (triggers[index]) begin
      if (triggers[index].holds_entry) begin
        fail($sformatf("%s: trigger at %0h resolved as ignored but never left the queue", phase,
                       triggers[index].trigger_time));
        triggers[index].holds_entry = 1'b0;
      end
    end
    $display("%s: %s done, %0d events, %0d late, %0d overflowed, %0d ignored", test_name, phase,
             count_seen[3], count_seen[0], count_seen[1], count_seen[2]);
  endtask

  task automatic finish_run(string phase);
    stop_run();
    wait_drained(400_000);
    settle(phase);
  endtask

  task automatic reset_device(int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    cfg_st_start <= 1'b0;
    cfg_st_stop <= 1'b0;
    cfg_st_arm_valid <= 1'b0;
    tim_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    wait (unit_rst_n);
  endtask

  // Directed: windows inside and across slices, late and streaming triggers, run-start clip
  task automatic phase_basic();
    cfg_set_t set;
    $display("%s: windows, late and streaming triggers", test_name);
    cfg_trig_latency = 16'd120;
    set = make_set(64, 3, MODE_TRIGGERED, 40, 30);
    start_run(32'h0000_0040, 48'h0000_0100_0000, set);
    wait_cycles(50);

    // A trigger 10 ticks into the run is clipped at the run start
    wait_time(48'h0000_0100_0000 + 20);
    send_trigger(48'h0000_0100_0000 + 10);

    // Windows inside one slice and across two
    wait_time(48'h0000_0100_0000 + 200);
    trigger_behind(40);
    trigger_behind(10);
    wait_time(48'h0000_0100_0000 + 300);
    trigger_behind(50);
    trigger_behind(45);

    // Late by one tick and just in time
    wait_time(model_time + 80);
    trigger_behind(121);
    trigger_behind(120);

    // Overlapping windows, one per cycle
    repeat (6) trigger_behind(60);
    wait_time(48'h0000_0100_0000 + 900);

    // Switch to streaming, then send triggers into it
    arm(model_next_id + 2, make_set(64, 3, MODE_STREAMING, 0, 0));
    wait_time(model_time + 400);
    trigger_behind(20);
    trigger_behind(30);
    wait_time(model_time + 300);
    finish_run("basic");
  endtask

  // Directed: epoch boundaries, streaming clip on both sides and the held slices of DR-7
  task automatic phase_epochs();
    tick_time_t boundary;
    slice_id_t target;
    $display("%s: windows across epoch boundaries", test_name);
    cfg_trig_latency = 16'd150;
    start_run(32'hFFFF_FFF0, 48'h0000_0200_0000, make_set(48, 4, MODE_STREAMING, 0, 0));
    wait_cycles(100);

    // Streaming to triggered: a window reaching back is clipped at the boundary
    target = model_next_id + 1;
    arm(target, make_set(48, 4, MODE_TRIGGERED, 100, 20));
    while (!slices.exists(target)) @(posedge clk);
    boundary = slices[target].start;
    wait_time(boundary + 30);
    trigger_behind(10);

    // Triggered to triggered with a larger before, armed while the old slices are held
    target = model_next_id + 2;
    arm(target, make_set(32, 4, MODE_TRIGGERED, 300, 40));
    while (!slices.exists(target)) @(posedge clk);
    boundary = slices[target].start;
    wait_time(boundary + 12);
    trigger_behind(2);
    wait_time(boundary + 60);
    trigger_behind(10);

    // Triggered to streaming: a window reaching forward is clipped
    target = model_next_id + 1;
    arm(target, make_set(40, 4, MODE_STREAMING, 0, 0));
    while (!slices.exists(target)) @(posedge clk);
    boundary = slices[target].start;
    wait_time(boundary + 2);
    send_trigger(boundary - 5);
    wait_time(boundary + 400);
    finish_run("epochs");
  endtask

  // Directed: 64 pending and a 65th, then triggers pending at STOP
  task automatic phase_overflow();
    tick_time_t base;
    $display("%s: 64 pending triggers and a 65th", test_name);
    cfg_trig_latency = 16'd400;
    base = 48'h0000_0300_0000;
    start_run(32'h0000_1000, base, make_set(256, 2, MODE_TRIGGERED, 8, 8));
    wait_cycles(20);

    // Freeze the window so that no trigger beyond it can resolve
    window_frozen = 1'b1;
    wait_time(base + 600);
    repeat (PendingTriggers + 1) trigger_behind(2);
    wait_cycles(40);
    expect_equal("overflow after 65", count_seen[1], 1);
    window_frozen = 1'b0;
    wait_time(model_time + 800);

    // The next event carries the overflow flag, and later ones do not
    trigger_behind(5);
    trigger_behind(5);
    wait_time(model_time + 600);

    // Pending at STOP: a slice that never opens ignores its trigger, a window past the end is clipped
    window_frozen = 1'b1;
    wait_time(model_time + 100);
    send_trigger(slice_end(window[$]) - 3);
    trigger_behind(3);
    wait_cycles(60);
    window_frozen = 1'b0;
    finish_run("overflow");
  endtask

  // Directed: triggers judged in the cycle the queue fills and in the cycles an entry leaves it,
  // including late triggers and triggers in a streaming epoch
  task automatic phase_queue_edges();
    tick_time_t base;
    tick_time_t held_time;
    tick_time_t streaming_time;
    slice_id_t target;
    int unsigned late_before;
    int unsigned overflow_before;
    $display("%s: triggers meeting a full queue and its frees", test_name);
    cfg_trig_latency = 16'd1000;
    ready_percent = 100;
    base = 48'h0000_0600_0000;
    start_run(32'h0000_2000, base, make_set(64, 3, MODE_TRIGGERED, 4, 4));
    wait_time(base + 1200);

    // Freeze the window, so the head's window never completes, and fill the queue in consecutive
    // cycles. The 65th and 66th are judged once the queue is full.
    window_frozen = 1'b1;
    wait_cycles(40);
    late_before = count_seen[0];
    overflow_before = count_seen[1];
    held_time = slice_end(window[$]) - 20;
    send_stream(held_time, PendingTriggers + 2, 0);
    wait_cycles(10);
    expect_equal("overflows once full", count_seen[1] - overflow_before, 2);

    // A late trigger meets the full queue and is counted late
    send_trigger(model_horizon - 5);
    last_sent = held_time;
    wait_cycles(10);
    expect_equal("late while full", count_seen[0] - late_before, 1);
    expect_equal("no overflow for a late trigger", count_seen[1] - overflow_before, 2);

    // Let the window move while a trigger is judged every cycle. Each handover frees one entry,
    // which the trigger of the next cycle takes, and the one judged with the handover is dropped.
    window_frozen = 1'b0;
    send_stream(held_time, 4000, 24);
    wait_cycles(10);

    // Arm a streaming set and judge triggers in its epoch every cycle across further handovers
    target = model_next_id + 4;
    arm(target, make_set(64, 3, MODE_STREAMING, 0, 0));
    streaming_time = slice_end(window[$]) + 64 * 4 + 10;
    send_stream(streaming_time, 4000, 24);
    wait_cycles(10);
    while (!slices.exists(target)) @(posedge clk);
    wait_time(model_time + 1200);

    // Fill the queue with streaming-epoch triggers whose slice has not opened, then judge one
    // every cycle while the block ignores them one by one
    while (pending_count() != 0) @(posedge clk);
    window_frozen = 1'b1;
    wait_cycles(40);
    streaming_time = slice_end(window[$]) + 100;
    send_stream(streaming_time, PendingTriggers + 2, 0);
    wait_cycles(10);
    window_frozen = 1'b0;
    send_stream(streaming_time, 4000, 40);
    wait_time(model_time + 1200);
    finish_run("queue edges");
    $display("%s: %0d dropped at a handover, %0d taken just after one, %0d late while full",
             test_name, free_drops, free_refills, full_lates);
    $display("%s: streaming-epoch triggers dropped while full %0d, as an entry left %0d", test_name,
             full_streaming_drops, free_streaming_drops);
    $display("%s: triggers dropped in the cycle an ignored one left %0d", test_name,
             ignore_free_drops);
    checks++;
    if (free_drops == 0 || free_refills == 0 || full_lates == 0 || full_streaming_drops == 0 ||
        free_streaming_drops == 0 || ignore_free_drops == 0) begin
      fail("a queue edge case was not reached");
    end
    ready_percent = 80;
  endtask

  // Directed: windows across a 2^32-tick boundary while slice IDs cross 2^16, where the
  // matcher's split subtractions borrow between halves
  task automatic phase_carries();
    tick_time_t boundary;
    $display("%s: windows across a 2^32-tick boundary", test_name);
    cfg_trig_latency = 16'd120;
    boundary = 48'h0001_0000_0000;
    start_run(32'h0000_FFF8, boundary - 48'd512, make_set(64, 3, MODE_TRIGGERED, 50, 30));
    wait_cycles(50);

    // Windows across the boundary, with T below it and then above it
    wait_time(boundary + 50);
    send_trigger(boundary - 10);
    wait_time(boundary + 100);
    send_trigger(boundary + 5);
    send_trigger(boundary + 30);
    send_trigger(boundary + 49);

    // A window just above it
    wait_time(boundary + 150);
    send_trigger(boundary + 60);
    wait_time(boundary + 500);
    finish_run("carries");
  endtask

  // Random runs with random commits and trigger bursts
  task automatic phase_random(int unsigned runs, int unsigned bursts);
    cfg_set_t set;
    int unsigned latency;
    $display("%s: %0d random runs", test_name, runs);
    for (int run = 0; run < runs; run++) begin
      latency = $urandom_range(80, 600);
      cfg_trig_latency = 16'(latency);
      front_lag = $urandom_range(0, 60);
      flush_delay_max = $urandom_range(3, 60);
      lane_max_cycles = $urandom_range(10, 300);
      ready_percent = $urandom_range(30, 100);
      trunc_percent = $urandom_range(0, 10);
      set = make_set($urandom_range(40, 200), $urandom_range(1, 6), mode_e'($urandom_range(0, 3) != 0),
                     $urandom_range(0, 300), $urandom_range(0, 300));
      start_run(slice_id_t'($urandom), {16'h0, 8'($urandom_range(1, 200)), 24'($urandom)}, set);
      wait_cycles($urandom_range(10, 3000));
      for (int burst = 0; burst < bursts; burst++) begin
        while (pending_count() > 24) @(posedge clk);
        if ($urandom_range(0, 2) == 0) begin
          set = make_set($urandom_range(40, 200), $urandom_range(1, 6),
                         mode_e'($urandom_range(0, 3) != 0), $urandom_range(0, 300),
                         $urandom_range(0, 300));
          arm(model_next_id + slice_id_t'($urandom_range(1, 3)), set);
        end
        repeat ($urandom_range(1, 12)) begin
          if ($urandom_range(0, 9) == 0) begin
            trigger_behind(latency + $urandom_range(1, 50));
          end else begin
            trigger_behind($urandom_range(0, latency));
          end
          wait_cycles($urandom_range(0, 40));
        end
        wait_cycles($urandom_range(100, 6000));
      end
      finish_run($sformatf("random run %0d", run));
    end
  endtask

  // Reset in mid-traffic, then a run in the first cycle after it
  task automatic phase_reset();
    $display("%s: reset in mid-traffic", test_name);
    cfg_trig_latency = 16'd100;
    front_lag = 10;
    start_run(32'h0000_0500, 48'h0000_0400_0000, make_set(32, 4, MODE_TRIGGERED, 50, 50));
    wait_time(48'h0000_0400_0000 + 300);
    repeat (10) begin
      trigger_behind($urandom_range(0, 90));
      wait_cycles($urandom_range(0, 30));
    end
    reset_device($urandom_range(1, 4));
    checks++;
    if (trig_st_ev_valid || trig_st_floor != '0) fail("matcher not idle after reset");
    start_run(32'h0000_0900, 48'h0000_0500_0000, make_set(32, 4, MODE_TRIGGERED, 50, 50));
    wait_time(48'h0000_0500_0000 + 300);
    repeat (10) begin
      trigger_behind($urandom_range(0, 90));
      wait_cycles($urandom_range(0, 30));
    end
    wait_time(model_time + 300);
    finish_run("reset");
  endtask

  `include "bw_tb_reset.svh"

  initial begin
    if (!$value$plusargs("TEST_NAME=%s", test_name)) test_name = "tb_trigger_matcher";
    errors = 0;
    checks = 0;
    edge_count = 0;
    events_seen = 0;
    clipped_seen = 0;
    multi_slice_seen = 0;
    releases_checked = 0;
    emitted_checks = 0;
    epoch_straddles_done = 0;
    free_drops = 0;
    free_refills = 0;
    full_lates = 0;
    full_streaming_drops = 0;
    free_streaming_drops = 0;
    ignore_free_drops = 0;
    model_time = '0;
    model_phase = 0;
    start_reset();
    tim_valid = 1'b0;
    tim_kind = 1'b0;
    tim_timestamp = '0;
    cfg_tbase_load = 1'b0;
    cfg_tbase_time = '0;
    cfg_trig_latency = 16'd2000;
    cfg_st_start = 1'b0;
    cfg_st_stop = 1'b0;
    cfg_st_arm_valid = 1'b0;
    cfg_st_run = '0;
    cfg_st_set = '0;
    cfg_st_arm = '0;
    front_lag = 8;
    flush_delay_max = 20;
    lane_max_cycles = 80;
    ready_percent = 80;
    trunc_percent = 5;
    window_frozen = 1'b0;
    reset_models();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(4);

    phase_basic();
    phase_epochs();
    phase_overflow();
    phase_queue_edges();
    phase_reset();
    phase_carries();
    phase_random(3, 12);

    $display("%s: %0d events, %0d clipped, %0d over several slices, %0d releases checked",
             test_name, events_seen, clipped_seen, multi_slice_seen, releases_checked);
    $display("%s: emitted epoch checked %0d times, %0d events newer than their first slice",
             test_name, emitted_checks, epoch_straddles_done);
    checks++;
    if (clipped_seen == 0 || multi_slice_seen == 0) fail("no clipped or multi-slice event");
    checks++;
    if (emitted_checks == 0 || epoch_straddles_done == 0) begin
      fail("no emitted epoch check, or no event newer than its first slice");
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
