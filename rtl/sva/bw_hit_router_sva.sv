// Hit router checker

module bw_hit_router_sva
  import bw_pkg::*;
  import bw_hit_router_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic st_rtr_open_valid,
    input logic rtr_st_open_ready,
    input win_open_t st_rtr_open,
    input logic st_rtr_close_valid,
    input logic rtr_st_close_ready,
    input slot_t st_rtr_close_slot,
    input logic [1:0] rtr_pa_valid,
    input rtr_item_t [1:0] rtr_pa_item,
    input logic pa_rtr_ready,
    input logic [1:0] rtr_wm_valid,
    input link_time_t [1:0] rtr_wm_time,
    input logic [1:0] rtr_mon_valid,
    input hit_event_t [1:0] rtr_mon_event,

    input logic grant0_valid,
    input link_t grant0_index,
    input logic grant1_valid,
    input link_t grant1_index,
    input logic can_grant,
    input logic [NumLinks-1:0] head_valid,
    input logic [NumLinks-1:0] head_fresh,
    input logic [NumLinks-1:0] head_beyond,
    input logic [NumLinks-1:0] head_undecided,
    input logic [NumLinks-1:0] head_waiting,
    input logic [NumLinks-1:0] head_armed_hold_next,
    input logic [NumLinks-1:0] head_eligible,
    input logic [NumLinks-1:0] head_droppable,
    input logic [NumLinks-1:0] head_wait,
    input logic [NumLinks-1:0] window_union,
    input logic [NumLinks-1:0] in_flight_next,
    input logic running,
    input logic drop_ok,
    input logic close_apply,
    input slot_t oldest_slot,
    input slot_t token_slot,
    input logic [$clog2(MaxDepth + 1)-1:0] open_count,
    input logic drop_direct,
    input logic [1:0] out_pa_valid,
    input rtr_item_t [1:0] out_pa_item,
    input tick_time_t [1:0] out_time,
    input logic [1:0] out_mon_valid,
    input logic token_flag,
    input logic token_at_outcome,
    input logic [1:0] direct_drop_pair,
    input logic [1:0] granted_drop,
    input tick_time_t [1:0] pair_time,
    input time_order_t pair_order,
    input tick_time_t [1:0] granted_time,
    input time_order_t granted_order
);


  localparam int unsigned CloseSlots = 4;

  logic [1:0] close_count_q;
  slot_t [CloseSlots-1:0] close_slots_q;
  logic close_fire;

  // Reports of waiting heads dropped at the arbiter while the pipeline was stalled
  logic direct_report;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      direct_report <= 1'b0;
    end else begin
      direct_report <= drop_direct;
    end
  end
  logic [NumSlots-1:0] slot_open_q;
  tick_time_t [NumSlots-1:0] slot_start_q;
  slice_ticks_t [NumSlots-1:0] slot_ticks_q;
  link_mask_t [NumSlots-1:0] slot_mask_q;
  logic pa_fire;
  logic token_fire;
  logic [NumSlots-1:0] slot_left_open;

  assign pa_fire = (|rtr_pa_valid) && pa_rtr_ready;
  assign token_fire = pa_fire && rtr_pa_valid[0] && rtr_pa_item[0].kind == RTR_CLOSE;
  assign close_fire = st_rtr_close_valid && rtr_st_close_ready;

  // Queue the closes in flight. A new close can be taken while the previous token waits for
  // page assembly, so up to two are outstanding.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_count_q <= '0;
      close_slots_q <= '0;
    end else begin
      case ({
        close_fire, token_fire
      })
        2'b10: begin
          close_slots_q[close_count_q] <= st_rtr_close_slot;
          close_count_q <= close_count_q + 1'b1;
        end
        2'b01: begin
          close_slots_q <= close_slots_q >> SlotW;
          close_count_q <= close_count_q - 1'b1;
        end
        2'b11: begin
          close_slots_q <= close_slots_q >> SlotW;
          close_slots_q[close_count_q-1'b1] <= st_rtr_close_slot;
        end
        default: ;
      endcase
    end
  end

  // Shadow the open slices by slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_open_q  <= '0;
      slot_start_q <= '0;
      slot_ticks_q <= '0;
      slot_mask_q  <= '0;
    end else begin
      if (token_fire) begin
        slot_open_q[rtr_pa_item[0].slot] <= 1'b0;
      end
      if (st_rtr_open_valid && rtr_st_open_ready) begin
        slot_open_q[st_rtr_open.slot]  <= 1'b1;
        slot_start_q[st_rtr_open.slot] <= st_rtr_open.start;
        slot_ticks_q[st_rtr_open.slot] <= st_rtr_open.ticks;
        slot_mask_q[st_rtr_open.slot]  <= st_rtr_open.link_mask;
      end
    end
  end

  // Handshakes
  a_pa_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (|rtr_pa_valid) && !pa_rtr_ready |=> rtr_pa_valid == $past(
      rtr_pa_valid
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Only a valid lane holds a defined item
  for (genvar lane = 0; lane < 2; lane++) begin : g_held
    a_pa_stable_item :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rtr_pa_valid[lane] && !pa_rtr_ready |=>
                     rtr_pa_item[lane] == $past(
        rtr_pa_item[lane]
    ))
    else bw_sva_pkg::fail($sformatf("%m"));
  end

  a_open_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   st_rtr_open_valid && !rtr_st_open_ready |=>
                   st_rtr_open_valid && st_rtr_open == $past(
      st_rtr_open
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_close_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   st_rtr_close_valid && !rtr_st_close_ready |=>
                   st_rtr_close_valid && st_rtr_close_slot == $past(
      st_rtr_close_slot
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Grants
  a_grants_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   can_grant && grant0_valid && grant1_valid |-> grant0_index != grant1_index)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_grant_has_item :
  assert property (@(posedge clk) disable iff (!rst_n)
                   can_grant && grant0_valid |-> head_valid[grant0_index] &&
                   (!grant1_valid || head_valid[grant1_index]))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Hold the links with an item in the two stages after the grant, and the heads flagged for an
  // armed HOLD set
  logic [NumLinks-1:0] in_flight_q;
  logic [NumLinks-1:0] head_armed_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      head_armed_hold <= '0;
    end else begin
      in_flight_q <= in_flight_next;
      head_armed_hold <= head_armed_hold_next;
    end
  end

  // Apply the wait and request rules to the present flags. A head's first compare is made
  // before its item arrives, so the wait flag is compared with its unknown bits included.
  a_waiting_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_waiting === (head_beyond & {NumLinks{running}} & (head_wait | window_union)))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_eligible_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_eligible == (head_valid & head_fresh & ~(head_beyond & head_undecided) &
                   (~head_waiting | ({NumLinks{drop_ok}} & ~head_armed_hold))))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_droppable_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_droppable == (head_valid & head_fresh & head_waiting & ~head_undecided &
                   ~head_armed_hold & ~in_flight_q))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Tokens
  a_token_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (rtr_pa_valid[0] && rtr_pa_item[0].kind == RTR_CLOSE |-> !rtr_pa_valid[1]) and
                   (rtr_pa_valid[1] |-> rtr_pa_item[1].kind != RTR_CLOSE))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_token_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   token_fire |-> close_count_q != '0 && rtr_pa_item[0].slot == close_slots_q[0])
  else bw_sva_pkg::fail($sformatf("%m"));

  a_closes_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) close_fire |-> close_count_q < 2'd2)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Page assembly walks a slot's chains once, at its close token, so no item of that slot may
  // follow the token until the slot opens again. Lane 1 beside a token counts as behind it.
  always_comb begin
    slot_left_open = slot_open_q;
    if (token_fire) begin
      slot_left_open[rtr_pa_item[0].slot] = 1'b0;
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_after_close
    a_item_after_close :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pa_fire && rtr_pa_valid[lane] && rtr_pa_item[lane].kind != RTR_CLOSE |->
                     slot_left_open[rtr_pa_item[lane].slot])
    else bw_sva_pkg::fail($sformatf("%m"));
  end

  a_close_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   close_apply |-> open_count != '0 && oldest_slot == token_slot)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_token_flag :
  assert property (@(posedge clk) disable iff (!rst_n) token_flag == token_at_outcome)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_window_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   st_rtr_open_valid && rtr_st_open_ready |-> 32'(open_count) < MaxDepth)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Every item placed by the outcome stage lies inside an open slice that has its link
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic [TimeW-1:0] from_start;

    assign from_start = out_time[lane] - slot_start_q[out_pa_item[lane].slot];

    a_placed_in_slice :
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_pa_valid[lane] && out_pa_item[lane].kind != RTR_CLOSE |->
                     slot_open_q[out_pa_item[lane].slot] &&
                     slot_mask_q[out_pa_item[lane].slot][out_pa_item[lane].link] &&
                     from_start < TimeW'(slot_ticks_q[out_pa_item[lane].slot]) &&
                     from_start[TickW-1:0] == out_pa_item[lane].tick)
    else bw_sva_pkg::fail($sformatf("%m"));

    a_drop_not_placed :
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_mon_valid[lane] |-> !out_pa_valid[lane])
    else bw_sva_pkg::fail($sformatf("%m"));

    a_drop_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rtr_mon_valid[lane] |-> rtr_wm_valid[lane] &&
                     rtr_mon_event[lane].link == rtr_wm_time[lane].link &&
                     rtr_mon_event[lane].outcome != DROP_NONE)
    else bw_sva_pkg::fail($sformatf("%m"));

    // A waiting hit dropped at the arbiter is truncated
    a_direct_drop_truncated :
    assert property (@(posedge clk) disable iff (!rst_n)
                     direct_report && rtr_mon_valid[lane] |->
                     rtr_mon_event[lane].outcome == DROP_TRUNCATED)
    else bw_sva_pkg::fail($sformatf("%m"));
  end

  // Direct and granted drops reach the drop report in different cycles
  a_drop_sources_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(|direct_drop_pair && |granted_drop))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Order the two drops of a cycle by the registered part compares as the full compare does
  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   |direct_drop_pair |-> time_after(pair_order) == (pair_time[1] > pair_time[0]))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_granted_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   |granted_drop |->
                   time_after(granted_order) == (granted_time[1] > granted_time[0]))
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_hit_router bw_hit_router_sva u_bw_hit_router_sva (
    .clk(clk),
    .rst_n(local_rst_n),
    .st_rtr_open_valid(st_rtr_open_valid),
    .rtr_st_open_ready(rtr_st_open_ready),
    .st_rtr_open(st_rtr_open),
    .st_rtr_close_valid(st_rtr_close_valid),
    .rtr_st_close_ready(rtr_st_close_ready),
    .st_rtr_close_slot(st_rtr_close_slot),
    .rtr_pa_valid(rtr_pa_valid),
    .rtr_pa_item(rtr_pa_item),
    .pa_rtr_ready(pa_rtr_ready),
    .rtr_wm_valid(rtr_wm_valid),
    .rtr_wm_time(rtr_wm_time),
    .rtr_mon_valid(rtr_mon_valid),
    .rtr_mon_event(rtr_mon_event),
    .grant0_valid(drop_direct ? drop0_valid : grant0_valid),
    .grant0_index(drop_direct ? drop0_index : grant0_index),
    .grant1_valid(drop_direct ? drop1_valid : grant1_valid),
    .grant1_index(drop_direct ? drop1_index : grant1_index),
    .can_grant(grant_fire || drop_direct),
    .head_valid(heads_rtr_valid),
    .head_fresh(u_heads.head_fresh_q),
    .head_beyond(u_heads.head_beyond_q),
    .head_undecided(u_heads.undecided_q),
    .head_waiting(heads_rtr_waiting),
    .head_armed_hold_next(u_heads.armed_hold_d),
    .head_eligible(heads_rtr_eligible),
    .head_droppable(heads_rtr_droppable),
    .head_wait(u_heads.wait_q),
    .window_union(window_rtr_union),
    .in_flight_next(link_in_flight_d),
    .running(running_q),
    .drop_ok(drop_ok_q),
    .close_apply(close_apply),
    .oldest_slot(window_rtr_slices[0].slot),
    .token_slot(stages_rtr_item_s3[0].close_slot),
    .open_count(window_rtr_count),
    .drop_direct(direct_valid_q != '0),
    .out_pa_valid(stages_rtr_push_valid),
    .out_pa_item(stages_rtr_push_item),
    .out_time({stages_rtr_item_s3[1].tick_time, stages_rtr_item_s3[0].tick_time}),
    .out_mon_valid(stages_rtr_event_valid),
    .token_flag(token_s[2]),
    .token_at_outcome(stages_rtr_valid_s3[0] && stages_rtr_item_s3[0].kind == RTR_CLOSE),
    .direct_drop_pair(pair_valid_q),
    .granted_drop(stages_rtr_wait_drop_s2),
    .pair_time(pair_time_q),
    .pair_order(pair_order_q),
    .granted_time({stages_rtr_item_s2[1].tick_time, stages_rtr_item_s2[0].tick_time}),
    .granted_order(wait_order_q)
);
