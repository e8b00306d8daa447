// Trigger matcher

module bw_trigger_matcher
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Extended triggers and local time
    input logic tbase_trig_valid,
    input tick_time_t tbase_trig_time,
    input logic tbase_trig_negative,
    input tick_time_t tbase_local_time,
    input logic [TriggerLatencyW-1:0] cfg_trig_latency,

    // Run state
    input logic st_trig_start,
    input logic st_trig_running,
    input slice_id_t st_trig_keep_id,

    // Slice lookup, one cycle later
    output slice_id_t  trig_st_look_id,
    input  trig_look_t st_trig_look,

    // Events to the slice table
    output logic trig_st_ev_valid,
    output rec_t trig_st_ev,
    input  logic st_trig_ev_ready,

    // Lowest time a pending or future trigger can hold
    output tick_time_t trig_st_floor,

    // Outcome pulses
    output trig_events_t trig_mon_events
);

  logic local_rst_n;

  // Register the core reset inside the unit
  bw_reset_stage u_reset_stage (
      .clk(clk),
      .rst_n(rst_n),
      .rst_stage_n(local_rst_n)
  );

  localparam int unsigned QueueW = $clog2(PendingTriggers);
  localparam int unsigned CountW = QueueW + 1;
  localparam int unsigned LowW = 16;
  localparam int unsigned HighW = TimeW - LowW;
  localparam int unsigned RelW = LowW + 3;
  localparam int unsigned IdHalfW = $bits(slice_id_t) / 2;
  localparam int unsigned HighHalfW = HighW / 2;
  localparam int unsigned TopW = HighW - LowW;
  localparam int unsigned RestartCycles = 3;

  typedef enum logic [2:0] {
    MATCH_IDLE = 3'd0,
    MATCH_FIND = 3'd1,
    MATCH_BACK = 3'd2,
    MATCH_FORWARD = 3'd3,
    MATCH_SEND = 3'd4
  } match_state_e;

  typedef enum logic [1:0] {
    STEP_LOOK = 2'd0,
    STEP_SUBTRACT = 2'd1,
    STEP_CLASSIFY = 2'd2,
    STEP_DECIDE = 2'd3
  } match_step_e;

  // Close flags gathered over the covered slices
  typedef struct packed {
    logic run_stop;
    logic forced;
    logic closed_by_depth;
    logic truncated;
  } close_flags_t;

  // Trigger horizon
  logic [RestartCycles-1:0] restart_q;
  logic [LowW:0] horizon_low_h1;
  logic [HighW-1:0] horizon_high_h1;
  logic [HighW-1:0] horizon_high_dec_h1;
  tick_time_t horizon_candidate_h2;
  tick_time_t horizon_q;
  tick_time_t horizon_delayed_q;

  // Judge stages
  logic judge_valid_j1;
  logic judge_late_j1;
  tick_time_t judge_time_j1;
  logic judge_ignore;
  logic judge_late;
  logic judge_overflow;
  logic judge_push;

  // Pending queue, head kept until resolved
  tick_time_t queue_q[PendingTriggers];
  logic [QueueW-1:0] queue_write_q;
  logic [QueueW-1:0] queue_read_q;
  logic [CountW-1:0] queue_count_q;
  logic queue_pop;
  logic queue_full;

  // Match engine
  match_state_e state_q;
  match_step_e step_q;
  logic step_decide;
  slice_id_t cursor_q;
  slice_id_t look_id_q;
  slice_id_t look_up_q;
  slice_id_t look_down_q;
  logic look_up_carry_q;
  logic look_down_borrow_q;
  logic find_back_q;
  tick_time_t trigger_time_q;
  logic [HighW-1:0] trigger_high_dec_q;
  logic trigger_high_borrow_q;
  logic [LowW:0] window_low_q;
  tick_time_t window_start;

  // Relative time of the looked-up slice, T minus its start
  logic [LowW:0] rel_low_d1;
  logic [LowW:0] rel_mid_d1;
  logic [LowW:0] rel_mid_borrow_d1;
  logic [TopW-1:0] rel_top_d1;
  logic [TopW-1:0] rel_top_borrow_d1;
  logic [LowW:0] rel_mid;
  trig_look_t look_d1;
  logic [HighW-1:0] rel_high;
  logic rel_negative;
  logic rel_big;
  logic signed [RelW-1:0] rel_signed;
  logic signed [RelW-1:0] look_ticks;
  logic signed [RelW-1:0] window_before;
  logic signed [RelW-1:0] window_after;
  logic [LowW-1:0] rel_end_room;
  logic t_below_d2;
  logic t_beyond_d2;
  logic window_start_below_d2;
  logic window_end_beyond_d2;
  logic [LowW-1:0] rel_d2;
  logic [LowW-1:0] end_room_d2;
  trig_look_t look_d2;

  // Event being built
  epoch_t event_epoch_q;
  trigger_ticks_t event_before_q;
  trigger_ticks_t event_after_q;
  logic [2:0] event_uplinks_q;
  link_mask_t event_link_mask_q;
  slot_t event_first_q;
  slot_count_t event_count_q;
  link_mask_t event_chain_q;
  link_mask_t event_dead_q;
  close_flags_t event_close_flags_q;
  logic event_clipped_q;
  logic front_clipped_q;
  tick_time_t front_start_q;
  logic [LowW-1:0] front_rel_q;
  logic [LowW-1:0] back_room_q;
  logic [LowW-1:0] last_end_room_q;
  tick_time_t last_start_q;
  logic [LowW-1:0] last_rel_q;
  slice_id_t event_id_q;
  logic overflow_seen_q;
  logic ev_valid_q;
  rec_t ev_q;
  logic ev_take;

  // Resolutions, one per cycle
  logic accept_fire;
  logic ignore_fire;
  logic ignore_want;
  logic finish_fire;
  logic back_clip;
  logic forward_clip;
  logic engine_busy;
  logic look_present;

  // Trigger floor
  tick_time_t floor_q;
  tick_time_t floor_candidate;
  logic floor_open;

  // Restart the horizon at START, ignoring candidates formed from the old local time
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      restart_q <= '0;
    end else begin
      restart_q <= {restart_q[RestartCycles-2:0], st_trig_start};
    end
  end

  // Subtract the latency
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      horizon_low_h1 <= '0;
      horizon_high_h1 <= '0;
      horizon_high_dec_h1 <= '0;
    end else begin
      horizon_low_h1 <= {1'b0, tbase_local_time[LowW-1:0]} - {1'b0, cfg_trig_latency};
      horizon_high_h1 <= tbase_local_time[TimeW-1:LowW];
      horizon_high_dec_h1 <= tbase_local_time[TimeW-1:LowW] - 1'b1;
    end
  end

  // Select high half, clamp at zero
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      horizon_candidate_h2 <= '0;
    end else if (horizon_low_h1[LowW] && (horizon_high_h1 == '0)) begin
      horizon_candidate_h2 <= '0;
    end else if (horizon_low_h1[LowW]) begin
      horizon_candidate_h2 <= {horizon_high_dec_h1, horizon_low_h1[LowW-1:0]};
    end else begin
      horizon_candidate_h2 <= {horizon_high_h1, horizon_low_h1[LowW-1:0]};
    end
  end

  // Hold the horizon monotonic
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      horizon_q <= '0;
      horizon_delayed_q <= '0;
    end else begin
      if (st_trig_start) begin
        horizon_q <= '0;
      end else if ((restart_q == '0) && (horizon_candidate_h2 > horizon_q)) begin
        horizon_q <= horizon_candidate_h2;
      end
      horizon_delayed_q <= st_trig_start ? '0 : horizon_q;
    end
  end

  // Compare with the horizon
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      judge_valid_j1 <= 1'b0;
      judge_late_j1  <= 1'b0;
      judge_time_j1  <= '0;
    end else begin
      judge_valid_j1 <= tbase_trig_valid;
      if (tbase_trig_valid) begin
        judge_late_j1 <= tbase_trig_negative || (tbase_trig_time < horizon_q);
        judge_time_j1 <= tbase_trig_time;
      end
    end
  end

  // Judge each trigger
  assign queue_full = (queue_count_q == CountW'(PendingTriggers));
  assign judge_ignore = judge_valid_j1 && !st_trig_running;
  assign judge_late = judge_valid_j1 && st_trig_running && judge_late_j1;
  assign judge_overflow = judge_valid_j1 && st_trig_running && !judge_late_j1 && queue_full;
  assign judge_push = judge_valid_j1 && st_trig_running && !judge_late_j1 && !queue_full;

  always_ff @(posedge clk) begin
    if (judge_push) begin
      queue_q[queue_write_q] <= judge_time_j1;
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else if (st_trig_start) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (judge_push) queue_write_q <= queue_write_q + 1'b1;
      if (queue_pop) queue_read_q <= queue_read_q + 1'b1;
      if (judge_push != queue_pop) begin
        queue_count_q <= judge_push ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
      end
    end
  end

  // Step the engine every four cycles: look up, subtract, classify, decide
  assign engine_busy = (state_q != MATCH_IDLE);
  assign step_decide = (step_q == STEP_DECIDE) && (state_q != MATCH_SEND);

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      step_q <= STEP_LOOK;
    end else if (!engine_busy || (state_q == MATCH_SEND) || ignore_want) begin
      step_q <= STEP_LOOK;
    end else begin
      step_q <= match_step_e'(step_q + 1'b1);
    end
  end

  // Subtract the slice start from T in three pieces in parallel, each upper piece both with and
  // without a borrow. Adding the complement of the start gives the difference less one.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      rel_low_d1 <= '0;
      rel_mid_d1 <= '0;
      rel_mid_borrow_d1 <= '0;
      rel_top_d1 <= '0;
      rel_top_borrow_d1 <= '0;
      look_d1 <= '0;
    end else if (step_q == STEP_SUBTRACT) begin
      rel_low_d1 <= {1'b0, trigger_time_q[LowW-1:0]} - {1'b0, st_trig_look.start[LowW-1:0]};
      rel_mid_d1 <= {1'b0, trigger_time_q[2*LowW-1:LowW]} -
          {1'b0, st_trig_look.start[2*LowW-1:LowW]};
      rel_mid_borrow_d1 <= {1'b0, trigger_time_q[2*LowW-1:LowW]} +
          {1'b1, ~st_trig_look.start[2*LowW-1:LowW]};
      rel_top_d1 <= trigger_time_q[TimeW-1:2*LowW] - st_trig_look.start[TimeW-1:2*LowW];
      rel_top_borrow_d1 <= trigger_time_q[TimeW-1:2*LowW] + ~st_trig_look.start[TimeW-1:2*LowW];
      look_d1 <= st_trig_look;
    end
  end

  // Classify T and the window
  assign rel_mid = rel_low_d1[LowW] ? rel_mid_borrow_d1 : rel_mid_d1;
  assign rel_high = {rel_mid[LowW] ? rel_top_borrow_d1 : rel_top_d1, rel_mid[LowW-1:0]};
  assign rel_negative = rel_high[HighW-1];
  assign rel_big = rel_negative ? (rel_high != '1) : (rel_high != '0);
  assign rel_signed = {{(RelW - LowW) {rel_negative}}, rel_low_d1[LowW-1:0]};
  assign look_ticks = $signed(RelW'(look_d1.set.slice_ticks));
  assign rel_end_room = LowW'(look_d1.set.slice_ticks) - 1'b1 - rel_low_d1[LowW-1:0];

  // Take before from the slice under test while T is being found
  assign window_before = (state_q == MATCH_FIND) ? $signed(RelW'(look_d1.set.trigger_before)) :
      $signed(RelW'(event_before_q));
  assign window_after = $signed(RelW'(event_after_q));

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      t_below_d2 <= 1'b0;
      t_beyond_d2 <= 1'b0;
      window_start_below_d2 <= 1'b0;
      window_end_beyond_d2 <= 1'b0;
      rel_d2 <= '0;
      end_room_d2 <= '0;
      look_d2 <= '0;
    end else if (step_q == STEP_CLASSIFY) begin
      t_below_d2 <= rel_negative;
      t_beyond_d2 <= !rel_negative && (rel_big || (rel_signed >= look_ticks));
      window_start_below_d2 <= rel_negative || (!rel_big && (rel_signed < window_before));
      window_end_beyond_d2 <= !(rel_negative && rel_big) &&
          ((!rel_negative && rel_big) || ((rel_signed + window_after) >= look_ticks));
      rel_d2 <= rel_low_d1[LowW-1:0];
      end_room_d2 <= rel_end_room;
      look_d2 <= look_d1;
    end
  end

  assign look_present = look_d2.opened && look_d2.kept;

  // Resolve a trigger whose slice is streaming, before the run start, released or never opens
  always_comb begin
    ignore_want = 1'b0;
    if (step_decide && (state_q == MATCH_FIND)) begin
      if (!(look_d2.opened && look_d2.kept)) begin
        ignore_want = (look_d2.opened && find_back_q) || (!look_d2.opened && !st_trig_running);
      end else if (!t_below_d2 && !t_beyond_d2) begin
        ignore_want = (look_d2.set.mode == MODE_STREAMING);
      end
    end
  end

  // Wait a cycle when the judge reports an ignored trigger of its own
  assign ignore_fire = ignore_want && !judge_ignore;
  assign accept_fire = step_decide && (state_q == MATCH_FIND) && look_d2.opened && look_d2.kept &&
      !t_below_d2 && !t_beyond_d2 && (look_d2.set.mode == MODE_TRIGGERED);

  // Clip where the previous slice is gone, streaming or outside the run
  assign back_clip = !(look_d2.opened && look_d2.kept) || (look_d2.set.mode == MODE_STREAMING);
  assign forward_clip = (!look_d2.opened && !st_trig_running) ||
      (look_d2.opened && look_d2.kept && (look_d2.set.mode == MODE_STREAMING));
  assign finish_fire = step_decide && (state_q == MATCH_FORWARD) && look_d2.opened &&
      look_d2.kept && (look_d2.set.mode == MODE_TRIGGERED) && look_d2.complete &&
      !window_end_beyond_d2;

  assign ev_take = ev_valid_q && st_trig_ev_ready;
  assign queue_pop = ev_take || ignore_fire;

  // Form the neighbor IDs ahead of the decide step, so no adder follows the decision. The low
  // halves settle a cycle after the ID moves and the high halves a cycle later, while the next
  // decision comes three cycles after it at the earliest.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      look_up_q <= slice_id_t'(1);
      look_down_q <= '1;
      look_up_carry_q <= 1'b0;
      look_down_borrow_q <= 1'b1;
    end else begin
      {look_up_carry_q, look_up_q[IdHalfW-1:0]} <= {1'b0, look_id_q[IdHalfW-1:0]} + 1'b1;
      {look_down_borrow_q, look_down_q[IdHalfW-1:0]} <= {1'b0, look_id_q[IdHalfW-1:0]} - 1'b1;
      look_up_q[$bits(slice_id_t)-1:IdHalfW] <=
          look_id_q[$bits(slice_id_t)-1:IdHalfW] + look_up_carry_q;
      look_down_q[$bits(slice_id_t)-1:IdHalfW] <=
          look_id_q[$bits(slice_id_t)-1:IdHalfW] - look_down_borrow_q;
    end
  end

  // Walk the slices
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      state_q <= MATCH_IDLE;
      cursor_q <= '0;
      look_id_q <= '0;
      find_back_q <= 1'b0;
      trigger_time_q <= '0;
    end else if (st_trig_start) begin
      state_q <= MATCH_IDLE;
      find_back_q <= 1'b0;
    end else if (restart_q[0]) begin
      cursor_q <= st_trig_keep_id;
    end else begin
      unique case (state_q)
        MATCH_IDLE: begin
          if ((queue_count_q != '0) && (restart_q == '0)) begin
            state_q <= MATCH_FIND;
            trigger_time_q <= queue_q[queue_read_q];
            look_id_q <= cursor_q;
            find_back_q <= 1'b0;
          end
        end
        // Find the holder of T, looking again at a slice not yet opened
        MATCH_FIND: begin
          if (ignore_fire) begin
            state_q <= MATCH_IDLE;
          end else if (step_decide && !ignore_want && look_d2.opened) begin
            if (!look_d2.kept) begin
              look_id_q <= st_trig_keep_id;
              cursor_q  <= st_trig_keep_id;
            end else if (t_below_d2) begin
              look_id_q   <= look_down_q;
              find_back_q <= 1'b1;
            end else if (t_beyond_d2) begin
              look_id_q <= look_up_q;
              cursor_q  <= look_up_q;
            end else if (window_start_below_d2) begin
              state_q   <= MATCH_BACK;
              cursor_q  <= look_id_q;
              look_id_q <= look_down_q;
            end else begin
              state_q  <= MATCH_FORWARD;
              cursor_q <= look_id_q;
            end
          end
        end
        MATCH_BACK: begin
          if (step_decide) begin
            if (back_clip || !window_start_below_d2) begin
              state_q <= MATCH_FORWARD;
            end
            if (back_clip) begin
              look_id_q <= look_up_q;
            end else if (window_start_below_d2) begin
              look_id_q <= look_down_q;
            end
          end
        end
        MATCH_FORWARD: begin
          if (step_decide) begin
            if (finish_fire || forward_clip) begin
              state_q <= MATCH_SEND;
            end else if (look_present && look_d2.complete) begin
              look_id_q <= look_up_q;
            end
          end
        end
        MATCH_SEND: begin
          if (ev_take) begin
            state_q <= MATCH_IDLE;
          end
        end
        default: state_q <= MATCH_IDLE;
      endcase
    end
  end

  // Latch the slice of T
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      event_epoch_q <= '0;
      event_before_q <= '0;
      event_after_q <= '0;
      event_uplinks_q <= '0;
      event_link_mask_q <= '0;
    end else if (accept_fire) begin
      event_epoch_q <= look_d2.epoch;
      event_before_q <= look_d2.set.trigger_before;
      event_after_q <= look_d2.set.trigger_after;
      event_uplinks_q <= look_d2.set.uplinks;
      event_link_mask_q <= look_d2.set.link_mask;
    end
  end

  // Keep the last slice seen
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      last_start_q <= '0;
      last_rel_q <= '0;
      last_end_room_q <= '0;
    end else if (step_decide && look_present) begin
      last_start_q <= look_d2.start;
      last_rel_q <= rel_d2;
      last_end_room_q <= end_room_d2;
    end
  end

  // Find the window front
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      front_clipped_q <= 1'b0;
      front_start_q <= '0;
      front_rel_q <= '0;
      event_first_q <= '0;
    end else if (step_decide && (state_q == MATCH_FIND) && accept_fire &&
                 !window_start_below_d2) begin
      front_clipped_q <= 1'b0;
      event_first_q <= look_id_q[SlotW-1:0];
    end else if (step_decide && (state_q == MATCH_BACK)) begin
      if (back_clip) begin
        front_clipped_q <= 1'b1;
        front_start_q <= last_start_q;
        front_rel_q <= last_rel_q;
        event_first_q <= look_id_q[SlotW-1:0] + 1'b1;
      end else if (!window_start_below_d2) begin
        front_clipped_q <= 1'b0;
        event_first_q <= look_id_q[SlotW-1:0];
      end
    end
  end

  // Form the unclipped window start, T - before, low half first. T's high half less one takes
  // two cycles, long before an event is offered.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      window_low_q <= '0;
      trigger_high_dec_q <= '0;
      trigger_high_borrow_q <= 1'b0;
    end else if (engine_busy) begin
      window_low_q <= {1'b0, trigger_time_q[LowW-1:0]} - {1'b0, LowW'(event_before_q)};
      {trigger_high_borrow_q, trigger_high_dec_q[HighHalfW-1:0]} <=
          {1'b0, trigger_time_q[LowW+HighHalfW-1:LowW]} - 1'b1;
      trigger_high_dec_q[HighW-1:HighHalfW] <=
          trigger_time_q[TimeW-1:LowW+HighHalfW] - trigger_high_borrow_q;
    end
  end

  assign window_start = front_clipped_q ? front_start_q :
      {window_low_q[LowW] ? trigger_high_dec_q : trigger_time_q[TimeW-1:LowW],
       window_low_q[LowW-1:0]};

  // Gather the covered slices
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      event_count_q <= '0;
      event_chain_q <= '0;
      event_dead_q <= '0;
      event_close_flags_q <= '0;
      back_room_q <= '0;
      event_clipped_q <= 1'b0;
    end else if (accept_fire) begin
      event_count_q <= '0;
      event_chain_q <= '0;
      event_dead_q <= '0;
      event_close_flags_q <= '0;
      event_clipped_q <= 1'b0;
    end else if (step_decide && (state_q == MATCH_FORWARD)) begin
      if (forward_clip) begin
        event_clipped_q <= 1'b1;
        back_room_q <= last_end_room_q;
      end else if (look_present && look_d2.complete) begin
        event_count_q <= event_count_q + 1'b1;
        event_chain_q <= event_chain_q | look_d2.chain_mask;
        event_dead_q <= event_dead_q | look_d2.dead_mask;
        event_close_flags_q.run_stop <= event_close_flags_q.run_stop || look_d2.flags.run_stop;
        event_close_flags_q.forced <= event_close_flags_q.forced || look_d2.flags.forced;
        event_close_flags_q.closed_by_depth <= event_close_flags_q.closed_by_depth ||
            look_d2.flags.closed_by_depth;
        event_close_flags_q.truncated <= event_close_flags_q.truncated || look_d2.flags.truncated;
        back_room_q <= LowW'(event_after_q);
      end
    end
  end

  // Note an overflow for the next event formed, because a waiting event must not change
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      overflow_seen_q <= 1'b0;
    end else if (st_trig_start) begin
      overflow_seen_q <= 1'b0;
    end else if (judge_overflow) begin
      overflow_seen_q <= 1'b1;
    end else if ((state_q == MATCH_SEND) && !ev_valid_q) begin
      overflow_seen_q <= 1'b0;
    end
  end

  // Number events from START
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      event_id_q <= '0;
    end else if (st_trig_start) begin
      event_id_q <= '0;
    end else if (ev_take) begin
      event_id_q <= event_id_q + 1'b1;
    end
  end

  // Offer the event
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      ev_valid_q <= 1'b0;
      ev_q <= '0;
    end else if (st_trig_start) begin
      ev_valid_q <= 1'b0;
    end else if ((state_q == MATCH_SEND) && !ev_valid_q) begin
      ev_valid_q <= 1'b1;
      ev_q.is_event <= 1'b1;
      ev_q.slot <= event_first_q;
      ev_q.slot_count <= event_count_q;
      ev_q.slice_id <= event_id_q;
      ev_q.epoch <= event_epoch_q;
      ev_q.start <= window_start;
      ev_q.ticks <= SliceTicksW'((front_clipped_q ? front_rel_q :
                                 LowW'(event_before_q)) + back_room_q + 1'b1);
      ev_q.trigger_before <= event_before_q;
      ev_q.mode <= MODE_TRIGGERED;
      ev_q.uplinks <= event_uplinks_q;
      ev_q.link_mask <= event_link_mask_q;
      ev_q.chain_mask <= event_chain_q;
      ev_q.dead_mask <= event_dead_q;
      ev_q.flags <= '0;
      ev_q.flags.truncated <= event_close_flags_q.truncated;
      ev_q.flags.closed_by_depth <= event_close_flags_q.closed_by_depth;
      ev_q.flags.forced <= event_close_flags_q.forced;
      ev_q.flags.run_stop <= event_close_flags_q.run_stop;
      ev_q.flags.clipped <= front_clipped_q || event_clipped_q;
      ev_q.flags.trigger_overflow <= overflow_seen_q;
    end else if (ev_take) begin
      ev_valid_q <= 1'b0;
    end
  end

  // Hold the floor while a new head waits to be loaded, and open it once a stopped run has no
  // trigger left
  assign floor_open = !st_trig_running && (queue_count_q == '0) && !judge_valid_j1 &&
      !tbase_trig_valid;
  assign floor_candidate = (engine_busy && (trigger_time_q < horizon_delayed_q)) ? trigger_time_q :
      horizon_delayed_q;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      floor_q <= '0;
    end else if (st_trig_start) begin
      floor_q <= '0;
    end else if (floor_open) begin
      floor_q <= '1;
    end else if (!((queue_count_q != '0) && !engine_busy)) begin
      floor_q <= floor_candidate;
    end
  end

  // Drive outputs
  assign trig_st_look_id = look_id_q;
  assign trig_st_ev_valid = ev_valid_q;
  assign trig_st_ev = ev_q;
  assign trig_st_floor = floor_q;

  assign trig_mon_events.accepted = accept_fire;
  assign trig_mon_events.late = judge_late;
  assign trig_mon_events.overflowed = judge_overflow;
  assign trig_mon_events.ignored = judge_ignore || ignore_fire;

endmodule
