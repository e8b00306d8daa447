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
  localparam int unsigned PieceW = 8;
  localparam int unsigned Pieces = TimeW / PieceW;
  localparam int unsigned Parts = TimeW / LowW;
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

  // Join the compares of 16-bit parts, each part deciding where the parts above it are equal
  function automatic logic join_parts(input logic [Parts-1:0] decided,
                                      input logic [Parts-1:1] same);
    join_parts = decided[0];
    for (int part = 1; part < Parts; part++) begin
      join_parts = decided[part] || (same[part] && join_parts);
    end
  endfunction

  // Trigger horizon
  logic [RestartCycles-1:0] restart_q;
  (* keep *) logic [PieceW:0] horizon_first;
  (* keep *) logic [PieceW:0] horizon_second;
  (* keep *) logic [PieceW:0] horizon_second_borrow;
  (* keep *) logic [PieceW:0] horizon_latency_up;
  logic [LowW:0] horizon_low_h1;
  logic [HighW-1:0] horizon_high_h1;
  logic [LowW-1:0] horizon_mid_dec_h1;
  logic horizon_mid_zero_h1;
  logic [TopW-1:0] horizon_top_dec_h1;
  logic [HighW-1:0] horizon_high_dec_h1;
  logic horizon_borrow_h1;
  logic horizon_clamp_h1;
  tick_time_t horizon_plain_h1;
  tick_time_t horizon_lowered_h1;
  (* keep *) logic [Parts-1:0] horizon_above_plain_part;
  (* keep *) logic [Parts-1:1] horizon_above_plain_same;
  (* keep *) logic [Parts-1:0] horizon_above_lowered_part;
  (* keep *) logic [Parts-1:1] horizon_above_lowered_same;
  (* keep *) logic [Parts-1:0] horizon_rising_plain_part;
  (* keep *) logic [Parts-1:1] horizon_rising_plain_same;
  (* keep *) logic [Parts-1:0] horizon_rising_lowered_part;
  (* keep *) logic [Parts-1:1] horizon_rising_lowered_same;
  logic horizon_above_lowered_h1;
  logic horizon_above_plain_h1;
  logic horizon_rising_lowered_h1;
  logic horizon_rising_plain_h1;
  logic horizon_above_h1;
  logic horizon_rising_h1;
  tick_time_t horizon_candidate_h2;
  logic horizon_above_h2;
  logic horizon_rising_h2;
  logic horizon_raise;
  logic horizon_raised_q;
  (* keep *) logic horizon_load;
  (* keep *) logic horizon_take;
  (* keep *) logic horizon_delayed_load;
  (* keep *) logic horizon_delayed_take;
  tick_time_t horizon_q;
  tick_time_t horizon_delayed_q;

  // Judge stages
  logic judge_valid_j1;
  logic judge_late_j1;
  (* keep *) logic [Parts-1:0] judge_part_below;
  (* keep *) logic [Parts-1:1] judge_part_same;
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
  logic queue_write;
  (* keep *) tick_time_t queue_head;
  (* keep *) logic [CountW-1:0] queue_count_up;
  (* keep *) logic [CountW-1:0] queue_count_down;
  (* keep *) logic queue_write_load;
  (* keep *) logic queue_write_step;
  (* keep *) logic queue_read_load;
  (* keep *) logic queue_read_step;
  (* keep *) logic queue_count_load;
  (* keep *) logic queue_count_step;

  // Match engine
  match_state_e state_q;
  logic walk_idle_q;
  match_step_e step_q;
  logic step_decide;
  logic decide_find_q;
  logic decide_back_q;
  logic decide_forward_q;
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
  (* keep *) logic [Pieces-2:0][PieceW:0] rel_piece;
  (* keep *) logic [Pieces-2:1][PieceW:0] rel_piece_borrow;
  (* keep *) logic [PieceW-1:0] rel_last;
  (* keep *) logic [PieceW-1:0] rel_last_borrow;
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
  slice_id_t event_id_next_q;
  logic event_id_carry_q;
  (* keep *) logic event_id_load;
  (* keep *) logic event_id_step;
  logic overflow_seen_q;
  logic ev_valid_q;
  rec_t ev_q;
  logic ev_take;

  // Resolutions, one per cycle
  logic accept_fire;
  logic ignore_fire;
  logic ignore_want;
  (* keep *) logic ignore_fixed;
  (* keep *) logic ignore_stopped;
  logic finish_fire;
  logic back_clip;
  logic forward_clip;
  logic engine_busy;
  logic look_present;
  logic look_triggered;
  (* keep *) logic look_take_cursor;
  (* keep *) logic look_take_keep;
  (* keep *) logic look_take_up;
  (* keep *) logic look_take_down;
  (* keep *) logic look_load;
  slice_id_t look_id_next;
  logic cursor_take_keep;
  logic cursor_take_up;
  logic cursor_take_look;
  (* keep *) logic cursor_load;
  slice_id_t cursor_next;

  // Trigger floor
  tick_time_t floor_q;
  tick_time_t floor_candidate;
  (* keep *) logic [Parts-1:0] floor_part_below;
  (* keep *) logic [Parts-1:1] floor_part_same;
  logic floor_trigger_below;
  logic floor_open;
  (* keep *) logic floor_load;
  (* keep *) logic floor_fill;
  (* keep *) logic floor_track;

  // Restart the horizon at START, ignoring candidates formed from the old local time
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      restart_q <= '0;
    end else begin
      restart_q <= {restart_q[RestartCycles-2:0], st_trig_start};
    end
  end

  // Subtract the latency in two 8-bit pieces, the upper one both with and without a borrow,
  // because local time arrives late in the cycle. The borrow is added to the latency, which comes
  // early, so no carry chain of local time is shared between the two.
  assign horizon_latency_up = {1'b0, cfg_trig_latency[LowW-1:PieceW]} + 1'b1;
  assign horizon_first = {1'b0, tbase_local_time[PieceW-1:0]} -
      {1'b0, cfg_trig_latency[PieceW-1:0]};
  assign horizon_second = {1'b0, tbase_local_time[LowW-1:PieceW]} -
      {1'b0, cfg_trig_latency[LowW-1:PieceW]};
  assign horizon_second_borrow = {1'b0, tbase_local_time[LowW-1:PieceW]} - horizon_latency_up;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      horizon_low_h1 <= '0;
      horizon_high_h1 <= '0;
      horizon_mid_dec_h1 <= '1;
      horizon_mid_zero_h1 <= 1'b1;
      horizon_top_dec_h1 <= '1;
    end else begin
      horizon_low_h1 <= {
        horizon_first[PieceW] ? horizon_second_borrow : horizon_second, horizon_first[PieceW-1:0]
      };
      horizon_high_h1 <= tbase_local_time[TimeW-1:LowW];
      horizon_mid_dec_h1 <= tbase_local_time[2*LowW-1:LowW] - 1'b1;
      horizon_mid_zero_h1 <= (tbase_local_time[2*LowW-1:LowW] == '0);
      horizon_top_dec_h1 <= tbase_local_time[TimeW-1:2*LowW] - 1'b1;
    end
  end

  // Decrement the high half in two 16-bit pieces, because local time arrives late in the cycle
  assign horizon_high_dec_h1 = {
    horizon_mid_zero_h1 ? horizon_top_dec_h1 : horizon_high_h1[HighW-1:LowW], horizon_mid_dec_h1
  };

  // Form both high halves of the next candidate, clamped at zero
  assign horizon_borrow_h1 = horizon_low_h1[LowW];
  assign horizon_clamp_h1 = horizon_borrow_h1 && (horizon_high_h1 == '0);
  assign horizon_plain_h1 = {horizon_high_h1, horizon_low_h1[LowW-1:0]};
  assign horizon_lowered_h1 = {horizon_high_dec_h1, horizon_low_h1[LowW-1:0]};

  // Compare both forms of the next candidate a cycle ahead with both values the horizon can then
  // hold, in 16-bit parts. The clamp applies to the lowered results alone.
  always_comb begin
    for (int part = 0; part < Parts; part++) begin
      horizon_above_plain_part[part] =
          horizon_plain_h1[part*LowW+:LowW] > horizon_q[part*LowW+:LowW];
      horizon_above_lowered_part[part] =
          horizon_lowered_h1[part*LowW+:LowW] > horizon_q[part*LowW+:LowW];
      horizon_rising_plain_part[part] =
          horizon_plain_h1[part*LowW+:LowW] > horizon_candidate_h2[part*LowW+:LowW];
      horizon_rising_lowered_part[part] =
          horizon_lowered_h1[part*LowW+:LowW] > horizon_candidate_h2[part*LowW+:LowW];
    end
    for (int part = 1; part < Parts; part++) begin
      horizon_above_plain_same[part] =
          horizon_plain_h1[part*LowW+:LowW] == horizon_q[part*LowW+:LowW];
      horizon_above_lowered_same[part] =
          horizon_lowered_h1[part*LowW+:LowW] == horizon_q[part*LowW+:LowW];
      horizon_rising_plain_same[part] =
          horizon_plain_h1[part*LowW+:LowW] == horizon_candidate_h2[part*LowW+:LowW];
      horizon_rising_lowered_same[part] =
          horizon_lowered_h1[part*LowW+:LowW] == horizon_candidate_h2[part*LowW+:LowW];
    end
  end

  assign horizon_above_plain_h1 = join_parts(horizon_above_plain_part, horizon_above_plain_same);
  assign horizon_above_lowered_h1 = !horizon_clamp_h1 &&
      join_parts(horizon_above_lowered_part, horizon_above_lowered_same);
  assign horizon_rising_plain_h1 = join_parts(horizon_rising_plain_part, horizon_rising_plain_same);
  assign horizon_rising_lowered_h1 = !horizon_clamp_h1 &&
      join_parts(horizon_rising_lowered_part, horizon_rising_lowered_same);
  assign horizon_above_h1 = horizon_borrow_h1 ? horizon_above_lowered_h1 : horizon_above_plain_h1;
  assign horizon_rising_h1 = horizon_borrow_h1 ? horizon_rising_lowered_h1 :
      horizon_rising_plain_h1;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      horizon_candidate_h2 <= '0;
      horizon_above_h2 <= 1'b0;
      horizon_rising_h2 <= 1'b0;
    end else begin
      if (horizon_clamp_h1) begin
        horizon_candidate_h2 <= '0;
      end else begin
        horizon_candidate_h2 <= horizon_borrow_h1 ? horizon_lowered_h1 : horizon_plain_h1;
      end
      horizon_above_h2 <= horizon_above_h1;
      horizon_rising_h2 <= horizon_rising_h1;
    end
  end

  // Raise the horizon to a larger candidate. After a raise the horizon holds the previous
  // candidate, so the candidate is judged against that one.
  assign horizon_raise = (restart_q == '0) &&
      (horizon_raised_q ? horizon_rising_h2 : horizon_above_h2);

  // Clear at START through a shared select, so the start input drives few gates
  assign horizon_load = st_trig_start || horizon_raise;
  assign horizon_take = horizon_raise && !st_trig_start;

  // Reload the delayed copy only where the horizon can have moved
  assign horizon_delayed_load = st_trig_start || horizon_raised_q;
  assign horizon_delayed_take = horizon_raised_q && !st_trig_start;

  // Hold the horizon monotonic
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      horizon_raised_q <= 1'b0;
      horizon_q <= '0;
      horizon_delayed_q <= '0;
    end else begin
      horizon_raised_q <= horizon_raise;
      if (horizon_load) begin
        horizon_q <= horizon_take ? horizon_candidate_h2 : '0;
      end
      if (horizon_delayed_load) begin
        horizon_delayed_q <= horizon_delayed_take ? horizon_q : '0;
      end
    end
  end

  // Compare with the horizon in 16-bit parts
  always_comb begin
    for (int part = 0; part < Parts; part++) begin
      judge_part_below[part] = tbase_trig_time[part*LowW+:LowW] < horizon_q[part*LowW+:LowW];
    end
    for (int part = 1; part < Parts; part++) begin
      judge_part_same[part] = tbase_trig_time[part*LowW+:LowW] == horizon_q[part*LowW+:LowW];
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      judge_valid_j1 <= 1'b0;
      judge_late_j1  <= 1'b0;
      judge_time_j1  <= '0;
    end else begin
      judge_valid_j1 <= tbase_trig_valid;
      if (tbase_trig_valid) begin
        judge_late_j1 <= tbase_trig_negative || join_parts(judge_part_below, judge_part_same);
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

  // Write the free entry whether or not the run is going, so the running flag does not reach the
  // write decode. The pointer moves only on a push.
  assign queue_write = judge_valid_j1 && !judge_late_j1 && !queue_full;

  always_ff @(posedge clk) begin
    if (queue_write) begin
      queue_q[queue_write_q] <= judge_time_j1;
    end
  end

  // Clear the pointers at START through one select each, so the start input drives few gates
  assign queue_write_load = st_trig_start || judge_push;
  assign queue_write_step = judge_push && !st_trig_start;
  assign queue_read_load = st_trig_start || queue_pop;
  assign queue_read_step = queue_pop && !st_trig_start;
  assign queue_count_load = st_trig_start || (judge_push != queue_pop);
  assign queue_count_step = (judge_push != queue_pop) && !st_trig_start;
  assign queue_count_up = queue_count_q + 1'b1;
  assign queue_count_down = queue_count_q - 1'b1;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_write_load) begin
        queue_write_q <= queue_write_step ? queue_write_q + 1'b1 : '0;
      end
      if (queue_read_load) begin
        queue_read_q <= queue_read_step ? queue_read_q + 1'b1 : '0;
      end
      if (queue_count_load) begin
        queue_count_q <= !queue_count_step ? '0 : judge_push ? queue_count_up : queue_count_down;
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

  // Subtract the slice start from T in 8-bit pieces, each upper piece both with and without a
  // borrow, because the start arrives late in the cycle. Adding the complement of the start gives
  // the difference less one.
  always_comb begin
    for (int piece = 0; piece < Pieces - 1; piece++) begin
      rel_piece[piece] = {1'b0, trigger_time_q[piece*PieceW+:PieceW]} -
          {1'b0, st_trig_look.start[piece*PieceW+:PieceW]};
    end
    for (int piece = 1; piece < Pieces - 1; piece++) begin
      rel_piece_borrow[piece] = {1'b0, trigger_time_q[piece*PieceW+:PieceW]} +
          {1'b1, ~st_trig_look.start[piece*PieceW+:PieceW]};
    end
  end

  assign rel_last = trigger_time_q[TimeW-1-:PieceW] - st_trig_look.start[TimeW-1-:PieceW];
  assign rel_last_borrow = trigger_time_q[TimeW-1-:PieceW] + ~st_trig_look.start[TimeW-1-:PieceW];

  // Join the pieces into three 16-bit parts, each upper part both with and without a borrow
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      rel_low_d1 <= '0;
      rel_mid_d1 <= '0;
      rel_mid_borrow_d1 <= '0;
      rel_top_d1 <= '0;
      rel_top_borrow_d1 <= '0;
      look_d1 <= '0;
    end else if (step_q == STEP_SUBTRACT) begin
      rel_low_d1 <= {
        rel_piece[0][PieceW] ? rel_piece_borrow[1] : rel_piece[1], rel_piece[0][PieceW-1:0]
      };
      rel_mid_d1 <= {
        rel_piece[2][PieceW] ? rel_piece_borrow[3] : rel_piece[3], rel_piece[2][PieceW-1:0]
      };
      rel_mid_borrow_d1 <= {
        rel_piece_borrow[2][PieceW] ? rel_piece_borrow[3] : rel_piece[3],
        rel_piece_borrow[2][PieceW-1:0]
      };
      rel_top_d1 <= {rel_piece[4][PieceW] ? rel_last_borrow : rel_last, rel_piece[4][PieceW-1:0]};
      rel_top_borrow_d1 <= {
        rel_piece_borrow[4][PieceW] ? rel_last_borrow : rel_last, rel_piece_borrow[4][PieceW-1:0]
      };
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

  // Resolve a trigger whose slice is streaming, before the run start, released or never opens.
  // The running flag comes late, so it joins only in the last gate.
  assign ignore_fixed = decide_find_q && ((look_d2.opened && !look_d2.kept && find_back_q) ||
      (look_present && !t_below_d2 && !t_beyond_d2 && (look_d2.set.mode == MODE_STREAMING)));
  assign ignore_stopped = decide_find_q && !look_d2.opened;
  assign ignore_want = ignore_fixed || (ignore_stopped && !st_trig_running);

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

  // Decode the decide step of each walk state a cycle ahead. A walk state holds through its
  // classify step, so only START can move it.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      decide_find_q <= 1'b0;
      decide_back_q <= 1'b0;
      decide_forward_q <= 1'b0;
    end else begin
      decide_find_q <= (step_q == STEP_CLASSIFY) && (state_q == MATCH_FIND) && !st_trig_start;
      decide_back_q <= (step_q == STEP_CLASSIFY) && (state_q == MATCH_BACK) && !st_trig_start;
      decide_forward_q <= (step_q == STEP_CLASSIFY) && (state_q == MATCH_FORWARD) &&
          !st_trig_start;
    end
  end

  // Select the next look-up ID without the start
  assign look_triggered = look_present && (look_d2.set.mode == MODE_TRIGGERED);
  assign look_take_cursor = walk_idle_q && (queue_count_q != '0) && (restart_q == '0);
  assign look_take_keep = decide_find_q && look_d2.opened && !look_d2.kept && !find_back_q;
  assign look_take_up = (decide_find_q && look_present && !t_below_d2 && t_beyond_d2) ||
      (decide_back_q && !look_triggered) ||
      (decide_forward_q && look_triggered && look_d2.complete && window_end_beyond_d2);
  assign look_take_down = (decide_find_q && look_present && t_below_d2) ||
      (decide_find_q && look_triggered && !t_beyond_d2 && window_start_below_d2) ||
      (decide_back_q && look_triggered && window_start_below_d2);

  assign look_id_next = ({$bits(slice_id_t){look_take_cursor}} & cursor_q) |
      ({$bits(slice_id_t){look_take_keep}} & st_trig_keep_id) |
      ({$bits(slice_id_t){look_take_up}} & look_up_q) |
      ({$bits(slice_id_t){look_take_down}} & look_down_q);

  // Hold the ID at START in the last gate before the flop
  assign look_load = (look_take_cursor || look_take_keep || look_take_up || look_take_down) &&
      !st_trig_start;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      look_id_q <= '0;
    end else if (look_load) begin
      look_id_q <= look_id_next;
    end
  end

  // Move the cursor to the keep pointer after START, or with the walk
  assign cursor_take_keep = restart_q[0] || look_take_keep;
  assign cursor_take_up = decide_find_q && look_present && !t_below_d2 && t_beyond_d2;
  assign cursor_take_look = decide_find_q && look_triggered && !t_below_d2 && !t_beyond_d2;

  assign cursor_next = ({$bits(slice_id_t){cursor_take_keep}} & st_trig_keep_id) |
      ({$bits(slice_id_t){cursor_take_up}} & look_up_q) |
      ({$bits(slice_id_t){cursor_take_look}} & look_id_q);
  assign cursor_load = (cursor_take_keep || cursor_take_up || cursor_take_look) && !st_trig_start;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      cursor_q <= '0;
    end else if (cursor_load) begin
      cursor_q <= cursor_next;
    end
  end

  // Follow the head while the engine idles, so the walk starts with the head it takes. T is read
  // only while the engine is busy.
  assign queue_head = queue_q[queue_read_q];

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      trigger_time_q <= '0;
    end else if (walk_idle_q) begin
      trigger_time_q <= queue_head;
    end
  end

  // Walk the slices. The idle flag is a copy of the idle state for the walk start, apart from
  // the wide enables that the state decode drives.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      state_q <= MATCH_IDLE;
      walk_idle_q <= 1'b1;
      find_back_q <= 1'b0;
    end else if (st_trig_start) begin
      state_q <= MATCH_IDLE;
      walk_idle_q <= 1'b1;
      find_back_q <= 1'b0;
    end else if (!restart_q[0]) begin
      unique case (state_q)
        MATCH_IDLE: begin
          if ((queue_count_q != '0) && (restart_q == '0)) begin
            state_q <= MATCH_FIND;
            walk_idle_q <= 1'b0;
            find_back_q <= 1'b0;
          end
        end
        // Find the holder of T, looking again at a slice not yet opened
        MATCH_FIND: begin
          if (ignore_fire) begin
            state_q <= MATCH_IDLE;
            walk_idle_q <= 1'b1;
          end else if (step_decide && !ignore_want && look_d2.opened) begin
            if (look_d2.kept && t_below_d2) begin
              find_back_q <= 1'b1;
            end else if (look_d2.kept && !t_beyond_d2) begin
              state_q <= window_start_below_d2 ? MATCH_BACK : MATCH_FORWARD;
            end
          end
        end
        MATCH_BACK: begin
          if (step_decide && (back_clip || !window_start_below_d2)) begin
            state_q <= MATCH_FORWARD;
          end
        end
        MATCH_FORWARD: begin
          if (step_decide && (finish_fire || forward_clip)) begin
            state_q <= MATCH_SEND;
          end
        end
        MATCH_SEND: begin
          if (ev_take) begin
            state_q <= MATCH_IDLE;
            walk_idle_q <= 1'b1;
          end
        end
        default: begin
          state_q <= MATCH_IDLE;
          walk_idle_q <= 1'b1;
        end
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
    end else if (decide_forward_q) begin
      // Gather without the running flag, which only clips where no slice is present
      if (forward_clip) begin
        event_clipped_q <= 1'b1;
        back_room_q <= last_end_room_q;
      end
      if (look_triggered && look_d2.complete) begin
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

  // Form the next event ID ahead in two halves. The high half settles two cycles after the ID
  // moves, and the next take comes at least ten cycles after a take.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      event_id_next_q <= slice_id_t'(1);
      event_id_carry_q <= 1'b0;
    end else begin
      {event_id_carry_q, event_id_next_q[IdHalfW-1:0]} <= {1'b0, event_id_q[IdHalfW-1:0]} + 1'b1;
      event_id_next_q[$bits(slice_id_t)-1:IdHalfW] <=
          event_id_q[$bits(slice_id_t)-1:IdHalfW] + event_id_carry_q;
    end
  end

  // Number events from START
  assign event_id_load = st_trig_start || ev_take;
  assign event_id_step = ev_take && !st_trig_start;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      event_id_q <= '0;
    end else if (event_id_load) begin
      event_id_q <= event_id_step ? event_id_next_q : '0;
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

  // Compare T with the delayed horizon in 16-bit parts
  always_comb begin
    floor_part_below[0] = trigger_time_q[LowW-1:0] < horizon_delayed_q[LowW-1:0];
    for (int part = 1; part < Parts; part++) begin
      floor_part_below[part] = trigger_time_q[part*LowW+:LowW] < horizon_delayed_q[part*LowW+:LowW];
      floor_part_same[part] = trigger_time_q[part*LowW+:LowW] == horizon_delayed_q[part*LowW+:LowW];
    end
  end

  // Hold the floor while a new head waits to be loaded, and open it once a stopped run has no
  // trigger left
  assign floor_open = !st_trig_running && (queue_count_q == '0) && !judge_valid_j1 &&
      !tbase_trig_valid;
  assign floor_trigger_below = join_parts(floor_part_below, floor_part_same);
  assign floor_candidate = (engine_busy && floor_trigger_below) ? trigger_time_q :
      horizon_delayed_q;

  // Clear at START through the two selects
  assign floor_load = st_trig_start || floor_open || !((queue_count_q != '0) && !engine_busy);
  assign floor_fill = floor_open && !st_trig_start;
  assign floor_track = !floor_open && !st_trig_start;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      floor_q <= '0;
    end else if (floor_load) begin
      floor_q <= floor_fill ? '1 : (floor_track ? floor_candidate : '0);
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
  assign trig_mon_events.ignored = ignore_fixed ||
      ((judge_valid_j1 || ignore_stopped) && !st_trig_running);

endmodule
