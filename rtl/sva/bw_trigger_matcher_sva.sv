// Trigger matcher checker

module bw_trigger_matcher_sva
  import bw_pkg::*;
#(
    parameter int unsigned LowW = 16
) (
    input logic clk,
    input logic rst_n,

    input logic st_trig_start,
    input logic trig_st_ev_valid,
    input rec_t trig_st_ev,
    input logic st_trig_ev_ready,
    input tick_time_t trig_st_floor,
    input trig_events_t trig_mon_events,

    // Internal state
    input logic [$clog2(PendingTriggers):0] queue_count_q,
    input logic judge_push,
    input logic queue_pop,
    input logic judge_valid_j1,
    input tick_time_t horizon_q,
    input logic [TimeW-LowW-1:0] horizon_high_h1,
    input logic [TimeW-LowW-1:0] horizon_high_dec_h1,
    input logic horizon_restarting,
    input tick_time_t horizon_candidate_h2,
    input logic horizon_raise,
    input tick_time_t horizon_delayed_q,
    input slice_id_t event_id_q,
    input slice_id_t event_id_next_q,
    input logic step_decide,
    input logic [2:0] decide_step_q,
    input logic [2:0] decide_state,
    input logic walk_idle_q,
    input logic idle,
    input slice_id_t look_id_q,
    input slice_id_t look_up_q,
    input slice_id_t look_down_q,
    input logic sending,
    input tick_time_t trigger_time_q,
    input logic [TimeW-LowW-1:0] trigger_high_dec_q
);

  logic ev_wait;
  rec_t ev_last_q;
  tick_time_t horizon_last_q;
  tick_time_t floor_last_q;

  assign ev_wait = trig_st_ev_valid && !st_trig_ev_ready;

  always_ff @(posedge clk) begin
    ev_last_q <= trig_st_ev;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horizon_last_q <= '0;
      floor_last_q   <= '1;
    end else begin
      horizon_last_q <= horizon_q;
      floor_last_q   <= trig_st_floor;
    end
  end

  // Queue never holds more than the pending limit, and is never popped empty
  a_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count_q) <= PendingTriggers)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(queue_count_q) == PendingTriggers) |-> !judge_push)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_count_q == '0) |-> !queue_pop)
  else bw_sva_pkg::fail($sformatf("%m"));

  // An event is offered only while its trigger is pending
  a_event_has_trigger :
  assert property (@(posedge clk) disable iff (!rst_n) trig_st_ev_valid |-> queue_count_q != '0)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Events hold until taken
  a_event_stable :
  assert property (@(posedge clk) disable iff (!rst_n || st_trig_start)
    ev_wait |=> trig_st_ev_valid && (trig_st_ev == ev_last_q))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Events are well formed
  a_event_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig_st_ev_valid |-> trig_st_ev.is_event && (trig_st_ev.mode == MODE_TRIGGERED) &&
                         (trig_st_ev.slot_count != '0) && (32'(trig_st_ev.slot_count) <= NumSlots) &&
                         (trig_st_ev.ticks != '0) && (trig_st_ev.slice_id == event_id_q))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Each trigger has one outcome, judged or resolved
  a_one_judge_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({trig_mon_events.late, trig_mon_events.overflowed, judge_push}))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_judge_needs_trigger :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trig_mon_events.late || trig_mon_events.overflowed) |-> judge_valid_j1)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The horizon never moves back within a run, and neither does the floor
  a_horizon_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$past(st_trig_start) |-> horizon_q >= horizon_last_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_floor_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!$past(st_trig_start) && (floor_last_q != '1)) |->
        trig_st_floor >= floor_last_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The high half less one, formed in two pieces, is exact
  a_horizon_high_dec :
  assert property (@(posedge clk) disable iff (!rst_n)
    horizon_high_dec_h1 == horizon_high_h1 - 1'b1)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The raise formed from compares a cycle ahead is the compare with the horizon itself
  a_horizon_raise :
  assert property (@(posedge clk) disable iff (!rst_n)
    horizon_raise == (!horizon_restarting && (horizon_candidate_h2 > horizon_q)))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The delayed horizon is the horizon of the cycle before, or zero after START
  a_horizon_delayed :
  assert property (@(posedge clk) disable iff (!rst_n)
    horizon_delayed_q == ($past(st_trig_start) ? '0 : $past(horizon_q)))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The decide flags registered a cycle ahead are the decode of the step and state
  a_decide_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_step_q == ({3{step_decide}} & decide_state))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The next event ID has settled when an event is taken
  a_event_id_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trig_st_ev_valid && st_trig_ev_ready) |-> event_id_next_q == event_id_q + 1'b1)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The idle copy follows the state
  a_walk_idle :
  assert property (@(posedge clk) disable iff (!rst_n) walk_idle_q == idle)
  else bw_sva_pkg::fail($sformatf("%m"));

  // A walk step takes its neighbor IDs from registers formed a cycle ahead
  a_look_neighbors :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_decide |-> (look_up_q == look_id_q + 1'b1) && (look_down_q == look_id_q - 1'b1))
  else bw_sva_pkg::fail($sformatf("%m"));

  // T's high half less one has settled when the event is formed
  a_trigger_high_dec :
  assert property (@(posedge clk) disable iff (!rst_n)
    sending |-> trigger_high_dec_q == trigger_time_q[TimeW-1:LowW] - 1'b1)
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_trigger_matcher bw_trigger_matcher_sva #(
    .LowW(LowW)
) u_bw_trigger_matcher_sva (
    .clk(clk),
    .rst_n(local_rst_n),
    .st_trig_start(st_trig_start),
    .trig_st_ev_valid(trig_st_ev_valid),
    .trig_st_ev(trig_st_ev),
    .st_trig_ev_ready(st_trig_ev_ready),
    .trig_st_floor(trig_st_floor),
    .trig_mon_events(trig_mon_events),
    .queue_count_q(queue_count_q),
    .judge_push(judge_push),
    .queue_pop(queue_pop),
    .judge_valid_j1(judge_valid_j1),
    .horizon_q(horizon_q),
    .horizon_high_h1(horizon_high_h1),
    .horizon_high_dec_h1(horizon_high_dec_h1),
    .horizon_restarting(restart_q != '0),
    .horizon_candidate_h2(horizon_candidate_h2),
    .horizon_raise(horizon_raise),
    .horizon_delayed_q(horizon_delayed_q),
    .event_id_q(event_id_q),
    .event_id_next_q(event_id_next_q),
    .step_decide(step_decide),
    .decide_step_q({decide_forward_q, decide_back_q, decide_find_q}),
    .decide_state({state_q == MATCH_FORWARD, state_q == MATCH_BACK, state_q == MATCH_FIND}),
    .walk_idle_q(walk_idle_q),
    .idle(state_q == MATCH_IDLE),
    .look_id_q(look_id_q),
    .look_up_q(look_up_q),
    .look_down_q(look_down_q),
    .sending(state_q == MATCH_SEND),
    .trigger_time_q(trigger_time_q),
    .trigger_high_dec_q(trigger_high_dec_q)
);
