// Hit router

module bw_hit_router
  import bw_pkg::*;
  import bw_hit_router_pkg::*;
(

    input logic clk,
    input logic rst_n,

    // Receiver FIFOs
    input logic [NumLinks-1:0] rx_rtr_valid,
    output logic [NumLinks-1:0] rtr_rx_ready,
    input rx_item_t [NumLinks-1:0] rx_rtr_item,
    input logic [NumLinks-1:0] rx_rtr_overflow,

    // Window events from the slice table
    input logic st_rtr_open_valid,
    output logic rtr_st_open_ready,
    input win_open_t st_rtr_open,
    input logic st_rtr_close_valid,
    output logic rtr_st_close_ready,
    input slot_t st_rtr_close_slot,
    input link_mask_t st_rtr_next_mask,
    input logic st_rtr_started,
    input logic st_rtr_running,
    input tick_time_t st_rtr_run_start_time,
    input window_tag_t st_rtr_window_tag,
    output logic rtr_st_beyond,
    output logic rtr_st_far,
    output window_tag_t rtr_st_beyond_tag,

    // Commit arms on their way to the slice table, and the armed mask
    input logic cfg_st_arm_valid,
    input slice_id_t cfg_st_arm_target,
    input policy_e cfg_st_arm_policy,
    input logic st_cfg_arm_done,
    input logic st_cfg_arm_accepted,
    input link_mask_t st_rtr_armed_mask,

    // Links with items waiting beyond the window, and every link while a HOLD set is armed, to
    // admission
    output link_mask_t rtr_adm_waiting,
    output link_mask_t rtr_adm_armed_hold,

    // Crowded live links under HOLD from admission, and the window-depth closes they hold back
    input link_mask_t adm_rtr_crowded,
    output logic rtr_st_depth_hold,

    // Waiting hits dropped while the next slice cannot open
    input logic st_rtr_drop_waiting,
    output logic rtr_st_drop_busy,
    output logic rtr_st_drop_valid,
    output tick_time_t rtr_st_drop_time,

    // Placed items and tokens to page assembly, lane 0 first
    output logic [1:0] rtr_pa_valid,
    output rtr_item_t [1:0] rtr_pa_item,
    input logic pa_rtr_ready,

    // Link times for the watermark tracker, and the links with an item not yet granted
    output logic [1:0] rtr_wm_valid,
    output link_time_t [1:0] rtr_wm_time,
    output link_mask_t rtr_wm_pending,

    // Drop events
    output logic [1:0] rtr_mon_valid,
    output hit_event_t [1:0] rtr_mon_event
);

  localparam int unsigned Lanes = RouterLanes;
  localparam int unsigned CloseSpacing = 22;

  // In the drop state each close costs about 7 cycles of drops, so closes are spaced further to
  // let the drops serve every waiting link at more than one item a tick
  localparam int unsigned DropCloseSpacing = 64;
  localparam int unsigned CloseGapW = $clog2(DropCloseSpacing + 1);
  localparam int unsigned DropRecentW = 6;
  localparam int unsigned HoldSlices = 3;

  logic local_rst_n;
  logic alive_q;

  // Run state
  logic running_q;
  logic started_q;
  tick_time_t run_start_q;
  link_mask_t next_mask_q;
  link_mask_t armed_mask_q;
  logic mask_changing;
  window_tag_t view_tag_q;
  logic run_rise;

  // Window copy
  window_slice_t [MaxDepth-1:0] window_rtr_slices;
  window_count_t window_rtr_count;
  tick_time_t window_rtr_base;
  tick_time_t window_rtr_end;
  link_mask_t window_rtr_union;
  link_mask_t window_rtr_union_next;
  offset_t [MaxDepth-1:0] window_rtr_start_offset;
  logic [MaxDepth-1:0] window_rtr_start_valid;
  logic window_rtr_update;
  logic window_rtr_open_fire;
  logic window_rtr_open_pending;
  logic window_rtr_open_truncated;
  logic window_rtr_newest_valid;
  slice_id_t window_rtr_newest_id;
  slice_ticks_t window_rtr_newest_ticks;
  tick_time_t hold_bound_q;
  logic hold_at_end_q;

  // Armed commit
  logic target_rtr_armed;
  logic target_rtr_known;
  logic target_rtr_bound_valid;
  logic target_rtr_changing;
  logic target_rtr_armed_hold;
  tick_time_t [CursorCopies-1:0] target_rtr_start;
  tick_time_t [CursorCopies-1:0] target_rtr_cursor_start;

  // Window events
  logic close_fire;
  logic [CloseGapW-1:0] close_gap_q;
  logic placeable_any_q;
  logic [DropRecentW-1:0] drop_recent_q;
  logic close_pending_q;
  slot_t close_slot_q;
  logic close_waiting;
  logic close_apply;
  logic token_in_flight;
  logic token_leaving;
  logic token_at_output;
  logic [2:0] token_s;
  logic skid_rtr_token_queued;

  // Link heads
  logic [NumLinks-1:0] heads_rtr_valid;
  rx_item_t [NumLinks-1:0] heads_rtr_item;
  logic [NumLinks-1:0] head_pop;
  logic [NumLinks-1:0] heads_rtr_waiting;
  logic [NumLinks-1:0] heads_rtr_eligible;
  logic [NumLinks-1:0] heads_rtr_droppable;
  logic [NumLinks-1:0] heads_rtr_far_waiting;
  logic [NumLinks-1:0] link_in_flight_d;
  logic drop_ok;
  logic drop_ok_q;
  logic drop_mode;
  logic drop_direct;
  logic grant_fire;
  logic grant0_waiting;
  logic grant1_waiting;

  // Arbiter
  logic skid_rtr_credit_available;
  logic credit_take;
  logic credit_return;
  logic can_grant;
  logic grant0_valid;
  link_t grant0_index;
  link_mask_t grant0_onehot;
  logic grant1_valid;
  link_t grant1_index;
  link_mask_t grant1_onehot;
  logic drop0_valid;
  link_t drop0_index;
  link_mask_t drop0_onehot;
  logic drop1_valid;
  link_t drop1_index;
  link_mask_t drop1_onehot;
  logic insert_token;
  rx_item_t grant0_item;
  rx_item_t grant1_item;

  // Pipeline
  logic [Lanes-1:0] valid_s1;
  grant_item_t [Lanes-1:0] item_s1;
  logic credit_s1;
  logic [Lanes-1:0] stages_rtr_valid_s2;
  offset_item_t [Lanes-1:0] stages_rtr_item_s2;
  logic credit_s2;
  logic [Lanes-1:0] stages_rtr_valid_s3;
  class_item_t [Lanes-1:0] stages_rtr_item_s3;
  logic credit_s3;

  // Outcome stage results
  logic [Lanes-1:0] stages_rtr_push_valid;
  rtr_item_t [Lanes-1:0] stages_rtr_push_item;
  logic [Lanes-1:0] stages_rtr_time_valid;
  logic [Lanes-1:0] stages_rtr_event_valid;
  drop_e [Lanes-1:0] stages_rtr_outcome;

  logic [Lanes-1:0] wm_valid_q;
  link_time_t [Lanes-1:0] wm_time_q;
  link_mask_t pending_q;
  logic [Lanes-1:0] mon_valid_q;
  hit_event_t [Lanes-1:0] mon_event_q;

  // Dropped waiting hits
  logic [Lanes-1:0] stages_rtr_wait_drop_s2;
  logic [Lanes-1:0] pair_valid_q;
  tick_time_t [Lanes-1:0] pair_time_q;
  time_order_t pair_order_q;
  time_order_t wait_order_q;
  logic drop_later1;
  logic drop_s2_later1;
  logic drop_valid_q;
  tick_time_t drop_time_q;

  // Waiting heads dropped at the arbiter while nothing can be granted
  logic [Lanes-1:0] direct_valid_q;
  link_t [Lanes-1:0] direct_index_q;
  rx_item_t [Lanes-1:0] direct_item;
  logic [Lanes-1:0] direct_hit;
  logic s2_items;

  // Register the core reset inside the unit
  bw_reset_stage u_reset_stage (
      .clk(clk),
      .rst_n(rst_n),
      .rst_stage_n(local_rst_n)
  );

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Register run state
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      running_q <= 1'b0;
      started_q <= 1'b0;
      run_start_q <= '0;
      next_mask_q <= '0;
      armed_mask_q <= '0;
      view_tag_q <= '0;
    end else begin
      running_q <= st_rtr_running;
      started_q <= st_rtr_started;
      run_start_q <= st_rtr_run_start_time;
      next_mask_q <= st_rtr_next_mask;
      armed_mask_q <= st_rtr_armed_mask;
      view_tag_q <= st_rtr_window_tag;
    end
  end

  assign run_rise = st_rtr_running && !running_q;

  // A head's wait judgement is registered, so a mask that changes makes it stale. Outside a run
  // no head waits, and the run start moves the window.
  assign mask_changing = running_q &&
      (st_rtr_next_mask != next_mask_q || st_rtr_armed_mask != armed_mask_q);

  // Keep the window copy
  bw_hit_router_window u_window (
      .clk(clk),
      .rst_n(local_rst_n),
      .rtr_window_alive(alive_q),
      .st_rtr_open_valid(st_rtr_open_valid),
      .rtr_st_open_ready(rtr_st_open_ready),
      .st_rtr_open(st_rtr_open),
      .rtr_window_run_rise(run_rise),
      .st_rtr_run_start_time(st_rtr_run_start_time),
      .rtr_window_close_apply(close_apply),
      .window_rtr_open_fire(window_rtr_open_fire),
      .window_rtr_open_pending(window_rtr_open_pending),
      .window_rtr_open_truncated(window_rtr_open_truncated),
      .window_rtr_update(window_rtr_update),
      .window_rtr_slices(window_rtr_slices),
      .window_rtr_count(window_rtr_count),
      .window_rtr_base(window_rtr_base),
      .window_rtr_end(window_rtr_end),
      .window_rtr_union(window_rtr_union),
      .window_rtr_union_next(window_rtr_union_next),
      .window_rtr_start_offset(window_rtr_start_offset),
      .window_rtr_start_valid(window_rtr_start_valid),
      .window_rtr_newest_valid(window_rtr_newest_valid),
      .window_rtr_newest_id(window_rtr_newest_id),
      .window_rtr_newest_ticks(window_rtr_newest_ticks)
  );

  // Take the end of the third oldest open slice as the bound of the close gate, or the window end
  // with fewer open. When the slice table decides a close it can be two closes ahead of this copy,
  // so the oldest open slice it sees is one of these three.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      hold_bound_q  <= '0;
      hold_at_end_q <= 1'b0;
    end else if (window_rtr_count > WindowCountW'(HoldSlices)) begin
      hold_bound_q  <= window_rtr_slices[HoldSlices].start;
      hold_at_end_q <= 1'b0;
    end else begin
      hold_bound_q  <= window_rtr_end;
      hold_at_end_q <= 1'b1;
    end
  end

  // Find the start of an armed commit's target slice
  bw_hit_router_target u_target (
      .clk(clk),
      .rst_n(local_rst_n),
      .cfg_st_arm_valid(cfg_st_arm_valid),
      .cfg_st_arm_target(cfg_st_arm_target),
      .cfg_st_arm_policy(cfg_st_arm_policy),
      .st_cfg_arm_done(st_cfg_arm_done),
      .st_cfg_arm_accepted(st_cfg_arm_accepted),
      .rtr_target_armed_mask(armed_mask_q),
      .rtr_target_newest_valid(window_rtr_newest_valid),
      .rtr_target_newest_id(window_rtr_newest_id),
      .rtr_target_newest_ticks(window_rtr_newest_ticks),
      .rtr_target_window_end(window_rtr_end),
      .target_rtr_armed(target_rtr_armed),
      .target_rtr_known(target_rtr_known),
      .target_rtr_bound_valid(target_rtr_bound_valid),
      .target_rtr_changing(target_rtr_changing),
      .target_rtr_armed_hold(target_rtr_armed_hold),
      .target_rtr_start(target_rtr_start),
      .target_rtr_cursor_start(target_rtr_cursor_start)
  );

  // Accept closes. A close waits while another token is on its way, so at most two are
  // outstanding, one of them at the output. A token in the outcome stage leaves for the buffer
  // in this cycle, so the next close is taken beside it unless the output already holds one,
  // which saves a cycle of every close in a catch-up.
  assign token_in_flight = |token_s;
  assign token_leaving = token_s == 3'b100;
  assign token_at_output = rtr_pa_valid[0] && rtr_pa_item[0].kind == RTR_CLOSE;

  assign rtr_st_close_ready = alive_q && !close_pending_q &&
      (!token_in_flight || (token_leaving && !token_at_output)) && !skid_rtr_token_queued &&
      (close_gap_q == '0);
  assign close_fire = st_rtr_close_valid && rtr_st_close_ready;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      close_pending_q <= 1'b0;
      close_slot_q <= '0;
    end else if (close_fire) begin
      close_pending_q <= 1'b1;
      close_slot_q <= st_rtr_close_slot;
    end else if (insert_token) begin
      close_pending_q <= 1'b0;
    end
  end

  // Space closes by CloseSpacing cycles that can grant while any head does not wait beyond the
  // window and none waits at or after the far end, or while the table's drop state was set in
  // the last 64 cycles. Each close stops the grants for 4 cycles and the drops until the next
  // slice opens, so closes back to back would starve the heads and their receivers would
  // overflow. While every head waits beyond the window under HOLD there is nothing to grant, and
  // while a head waits past the far end its receiver fills until the window has moved, so the
  // closes go on at once. The head test ignores freshness, because closes back to back keep
  // every head stale and would otherwise lift the spacing themselves.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      placeable_any_q <= 1'b0;
      drop_recent_q <= '0;
      close_gap_q <= '0;
    end else begin
      placeable_any_q <= |(heads_rtr_valid & ~heads_rtr_waiting) && !(|heads_rtr_far_waiting);
      if (st_rtr_drop_waiting) begin
        drop_recent_q <= '1;
      end else if (drop_recent_q != '0) begin
        drop_recent_q <= drop_recent_q - 1'b1;
      end
      if (close_fire) begin
        close_gap_q <= (st_rtr_drop_waiting || drop_recent_q != '0) ?
            CloseGapW'(DropCloseSpacing) : CloseGapW'(CloseSpacing);
      end else if (!placeable_any_q && drop_recent_q == '0) begin
        close_gap_q <= '0;
      end else if (close_gap_q != '0 && can_grant) begin
        close_gap_q <= close_gap_q - 1'b1;
      end
    end
  end

  // Apply the close when its token leaves the outcome stage
  assign close_waiting = token_s[2];
  assign close_apply   = close_waiting;

  // Hold the link heads
  bw_hit_router_heads u_heads (
      .clk(clk),
      .rst_n(local_rst_n),
      .rx_rtr_valid(rx_rtr_valid),
      .rtr_rx_ready(rtr_rx_ready),
      .rx_rtr_item(rx_rtr_item),
      .rx_rtr_overflow(rx_rtr_overflow),
      .rtr_heads_alive(alive_q),
      .rtr_heads_running(running_q),
      .rtr_heads_running_next(st_rtr_running),
      .rtr_heads_next_mask(next_mask_q),
      .rtr_heads_window_union(window_rtr_union),
      .rtr_heads_union_next(window_rtr_union_next),
      .rtr_heads_window_end(window_rtr_end),
      .rtr_heads_window_update(window_rtr_update),
      .rtr_heads_window_changing(window_rtr_open_fire || window_rtr_open_pending || close_fire),
      .rtr_heads_mask_changing(mask_changing),
      .rtr_heads_view_tag(view_tag_q),
      .rtr_heads_newest_valid(window_rtr_newest_valid),
      .rtr_heads_newest_ticks(window_rtr_newest_ticks),
      .rtr_heads_target_armed(target_rtr_armed),
      .rtr_heads_target_known(target_rtr_known),
      .rtr_heads_target_bound_valid(target_rtr_bound_valid),
      .rtr_heads_target_changing(target_rtr_changing),
      .rtr_heads_target_start(target_rtr_start),
      .rtr_heads_target_cursor_start(target_rtr_cursor_start),
      .rtr_heads_armed_mask(armed_mask_q),
      .rtr_heads_armed_hold(target_rtr_armed_hold),
      .rtr_heads_crowded(adm_rtr_crowded),
      .rtr_heads_hold_bound(hold_bound_q),
      .rtr_heads_hold_at_end(hold_at_end_q),
      .rtr_heads_open_pending(window_rtr_open_pending),
      .rtr_heads_pop(head_pop),
      .rtr_heads_drop_ok_next(drop_ok),
      .rtr_heads_in_flight_next(link_in_flight_d),
      .heads_rtr_valid(heads_rtr_valid),
      .heads_rtr_item(heads_rtr_item),
      .heads_rtr_waiting(heads_rtr_waiting),
      .heads_rtr_eligible(heads_rtr_eligible),
      .heads_rtr_droppable(heads_rtr_droppable),
      .heads_rtr_far_waiting(heads_rtr_far_waiting),
      .rtr_st_beyond(rtr_st_beyond),
      .rtr_st_far(rtr_st_far),
      .rtr_st_beyond_tag(rtr_st_beyond_tag),
      .rtr_st_depth_hold(rtr_st_depth_hold),
      .rtr_adm_waiting(rtr_adm_waiting),
      .rtr_adm_armed_hold(rtr_adm_armed_hold)
  );

  assign head_pop = (grant_fire ? (grant0_onehot | grant1_onehot) : '0) |
      (drop_direct ? (drop0_onehot | drop1_onehot) : '0);

  // Drop waiting heads only while no open of an untruncated slice is on its way, so the window
  // they are judged against is the one the slice table sees. A head that a truncated slice would
  // take is dropped as TRUNCATED either way.
  assign drop_ok = alive_q && st_rtr_drop_waiting &&
      !(st_rtr_open_valid && !st_rtr_open.truncated) &&
      !(window_rtr_open_pending && !window_rtr_open_truncated);

  // Keep dropping while no item can be granted, as when page assembly holds the router for a
  // whole close walk, because the receivers overflow otherwise. The drops report in place of the
  // outcome stage, so they wait while it reports an item. A link with an item in the classify or
  // outcome stage waits too, so its watermark times stay in order. The set is taken from the two
  // stages before into the heads' registered drop requests, and a link granted in the last cycle
  // has no head to drop.
  always_comb begin
    link_in_flight_d = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (valid_s1[lane] && item_s1[lane].kind != RTR_CLOSE) begin
        link_in_flight_d[item_s1[lane].link] = 1'b1;
      end
      if (stages_rtr_valid_s2[lane] && stages_rtr_item_s2[lane].kind != RTR_CLOSE) begin
        link_in_flight_d[stages_rtr_item_s2[lane].link] = 1'b1;
      end
    end
  end

  // Request the heads with last cycle's drop permission, so the arbiter does not wait for the
  // slice table's open, and take the grants only if the permission still holds. A grant that
  // a withdrawn permission could have given a waiting head is dropped whole, with its credit.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      drop_ok_q <= 1'b0;
    end else begin
      drop_ok_q <= drop_ok;
    end
  end

  // A direct drop reports a cycle later, in place of the outcome stage, so both stages ahead of
  // it must be free of items
  assign s2_items = (stages_rtr_valid_s2[0] && stages_rtr_item_s2[0].kind != RTR_CLOSE) ||
      stages_rtr_valid_s2[1];
  assign drop_mode = drop_ok_q && !can_grant && stages_rtr_time_valid == '0 && !s2_items;
  assign drop_direct = drop_mode && drop_ok;

  // Grant two links while the output buffer has a credit. Every such cycle takes one, whether
  // it grants or not, so the grant never waits for this cycle's page assembly ready. Grants stop
  // while a close token is ahead of the outcome stage, so an item behind the token is never
  // classified against the old base.
  assign credit_take = alive_q && skid_rtr_credit_available && !token_in_flight;
  assign can_grant = credit_take && !close_pending_q;
  assign insert_token = credit_take && close_pending_q;
  assign grant_fire = can_grant && (drop_ok || !drop_ok_q);

  // Give grants and direct drops a round robin each. The heads' requests then reach the item
  // mux without passing the credit and token checks, which arrive too late to gate them. The
  // one-hot grants drive the item mux and the pops without a decode.
  bw_rr_arb2 #(
      .N(NumLinks)
  ) u_arb (
      .clk(clk),
      .rst_n(local_rst_n),
      .req(heads_rtr_eligible),
      .accept(grant_fire),
      .grant0_valid(grant0_valid),
      .grant0_index(grant0_index),
      .grant0_onehot(grant0_onehot),
      .grant1_valid(grant1_valid),
      .grant1_index(grant1_index),
      .grant1_onehot(grant1_onehot)
  );

  bw_rr_arb2 #(
      .N(NumLinks)
  ) u_drop_arb (
      .clk(clk),
      .rst_n(local_rst_n),
      .req(heads_rtr_droppable),
      .accept(drop_direct),
      .grant0_valid(drop0_valid),
      .grant0_index(drop0_index),
      .grant0_onehot(drop0_onehot),
      .grant1_valid(drop1_valid),
      .grant1_index(drop1_index),
      .grant1_onehot(drop1_onehot)
  );

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      valid_s1   <= '0;
      credit_s1  <= 1'b0;
      token_s[0] <= 1'b0;
    end else begin
      token_s[0]  <= insert_token;
      valid_s1[0] <= insert_token || (grant_fire && grant0_valid);
      valid_s1[1] <= grant_fire && grant1_valid;
      credit_s1   <= credit_take;
    end
  end

  // Select the granted heads with one-hot muxes
  always_comb begin
    grant0_item = '0;
    grant1_item = '0;
    grant0_waiting = 1'b0;
    grant1_waiting = 1'b0;
    for (int link = 0; link < NumLinks; link++) begin
      if (grant0_onehot[link]) begin
        grant0_item = grant0_item | heads_rtr_item[link];
        grant0_waiting = grant0_waiting | heads_rtr_waiting[link];
      end
      if (grant1_onehot[link]) begin
        grant1_item = grant1_item | heads_rtr_item[link];
        grant1_waiting = grant1_waiting | heads_rtr_waiting[link];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert_token) begin
      item_s1[0].kind <= RTR_CLOSE;
      item_s1[0].link <= '0;
      item_s1[0].close_slot <= close_slot_q;
      item_s1[0].tick_time <= '0;
      item_s1[0].payload <= '0;
      item_s1[0].started <= started_q;
      item_s1[0].running <= running_q;
      item_s1[0].wait_drop <= 1'b0;
    end else begin
      item_s1[0].kind <= (grant0_item.kind == ITEM_MARKER) ? RTR_MARKER : RTR_HIT;
      item_s1[0].link <= grant0_index;
      item_s1[0].close_slot <= '0;
      item_s1[0].tick_time <= grant0_item.tick_time;
      item_s1[0].payload <= grant0_item.payload;
      item_s1[0].started <= started_q;
      item_s1[0].running <= running_q;
      item_s1[0].wait_drop <= grant0_waiting;
    end
    item_s1[1].kind <= (grant1_item.kind == ITEM_MARKER) ? RTR_MARKER : RTR_HIT;
    item_s1[1].link <= grant1_index;
    item_s1[1].close_slot <= '0;
    item_s1[1].tick_time <= grant1_item.tick_time;
    item_s1[1].payload <= grant1_item.payload;
    item_s1[1].started <= started_q;
    item_s1[1].running <= running_q;
    item_s1[1].wait_drop <= grant1_waiting;
  end

  // Classify the granted items
  bw_hit_router_stages u_stages (
      .clk(clk),
      .rst_n(local_rst_n),
      .rtr_stages_run_rise(run_rise),
      .rtr_stages_run_start(run_start_q),
      .rtr_stages_base(window_rtr_base),
      .rtr_stages_window_end(window_rtr_end),
      .rtr_stages_window(window_rtr_slices),
      .rtr_stages_start_offset(window_rtr_start_offset),
      .rtr_stages_start_valid(window_rtr_start_valid),
      .rtr_stages_valid_s1(valid_s1),
      .rtr_stages_item_s1(item_s1),
      .stages_rtr_valid_s2(stages_rtr_valid_s2),
      .stages_rtr_item_s2(stages_rtr_item_s2),
      .stages_rtr_valid_s3(stages_rtr_valid_s3),
      .stages_rtr_item_s3(stages_rtr_item_s3),
      .stages_rtr_outcome(stages_rtr_outcome),
      .stages_rtr_push_valid(stages_rtr_push_valid),
      .stages_rtr_push_item(stages_rtr_push_item),
      .stages_rtr_time_valid(stages_rtr_time_valid),
      .stages_rtr_event_valid(stages_rtr_event_valid),
      .stages_rtr_wait_drop_s2(stages_rtr_wait_drop_s2)
  );

  // Move the close token flags and credits with the stages
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      token_s[2:1] <= '0;
      credit_s2 <= 1'b0;
      credit_s3 <= 1'b0;
    end else begin
      token_s[2:1] <= token_s[1:0];
      credit_s2 <= credit_s1;
      credit_s3 <= credit_s2;
    end
  end

  // Buffer the items for page assembly and give back the credit of a cycle that pushed nothing
  assign credit_return = credit_s3 && stages_rtr_push_valid == '0;

  bw_hit_router_skid u_skid (
      .clk(clk),
      .rst_n(local_rst_n),
      .rtr_skid_credit_take(credit_take),
      .rtr_skid_credit_return(credit_return),
      .skid_rtr_credit_available(skid_rtr_credit_available),
      .rtr_skid_push_valid(stages_rtr_push_valid),
      .rtr_skid_push_item(stages_rtr_push_item),
      .rtr_pa_valid(rtr_pa_valid),
      .rtr_pa_item(rtr_pa_item),
      .pa_rtr_ready(pa_rtr_ready),
      .skid_rtr_token_queued(skid_rtr_token_queued)
  );

  // Register the direct drops and read their items a cycle later. The popped head stays in its
  // register for that cycle, because the receiver refills it only at the end of it.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      direct_valid_q <= '0;
      direct_index_q <= '0;
    end else begin
      direct_valid_q <= {drop_direct && drop1_valid, drop_direct && drop0_valid};
      if (drop_direct) begin
        direct_index_q <= {drop1_index, drop0_index};
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      direct_item[lane] = '0;
      for (int link = 0; link < NumLinks; link++) begin
        if (direct_index_q[lane] == LinkW'(link)) begin
          direct_item[lane] = direct_item[lane] | heads_rtr_item[link];
        end
      end
      direct_hit[lane] = direct_valid_q[lane] && direct_item[lane].kind == ITEM_HIT;
    end
  end

  // Report times and drops once per item, from the outcome stage or from a direct drop
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      wm_valid_q  <= '0;
      mon_valid_q <= '0;
    end else begin
      wm_valid_q  <= (direct_valid_q != '0) ? direct_valid_q : stages_rtr_time_valid;
      mon_valid_q <= (direct_valid_q != '0) ? direct_hit : stages_rtr_event_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (direct_valid_q[lane]) begin
        wm_time_q[lane].link <= direct_index_q[lane];
        wm_time_q[lane].tick_time <= direct_item[lane].tick_time;
        mon_event_q[lane].link <= direct_index_q[lane];
        mon_event_q[lane].outcome <= DROP_TRUNCATED;
      end else if (stages_rtr_time_valid[lane]) begin
        wm_time_q[lane].link <= stages_rtr_item_s3[lane].link;
        wm_time_q[lane].tick_time <= stages_rtr_item_s3[lane].tick_time;
        mon_event_q[lane].link <= stages_rtr_item_s3[lane].link;
        mon_event_q[lane].outcome <= stages_rtr_outcome[lane];
      end
    end
  end

  // Flag the links with a committed item in the receiver or an item in the head register. The
  // tracker does not declare such a link dead, so no item it delivered is left behind its death.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= rx_rtr_valid | heads_rtr_valid;
    end
  end

  // Collect the direct drops of each cycle. The later of the two is picked in the next stage,
  // because the compare does not fit behind the arbiter.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      pair_valid_q <= '0;
    end else begin
      pair_valid_q <= direct_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (direct_valid_q != '0) begin
      pair_time_q[0] <= direct_item[0].tick_time;
      pair_time_q[1] <= direct_item[1].tick_time;
      pair_order_q   <= time_order(direct_item[1].tick_time, direct_item[0].tick_time);
    end
  end

  // Compare the two granted times in parts as they enter the classify stage, which loads every
  // cycle, so the drop stage only joins the part flags
  always_ff @(posedge clk) begin
    wait_order_q <= time_order(item_s1[1].tick_time, item_s1[0].tick_time);
  end

  // Report the latest drop of each cycle, taking the granted drops from the classify stage input
  // so the next slice can open two cycles sooner after a close. Grants and direct drops never
  // share an arbiter cycle, so both reach this stage three cycles after their pop and never meet.
  assign drop_later1 = !pair_valid_q[0] || time_after(pair_order_q);
  assign drop_s2_later1 = !stages_rtr_wait_drop_s2[0] || time_after(wait_order_q);

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      drop_valid_q <= 1'b0;
      drop_time_q  <= '0;
    end else begin
      drop_valid_q <= |pair_valid_q || |stages_rtr_wait_drop_s2;
      if (|pair_valid_q) begin
        drop_time_q <= (pair_valid_q[1] && drop_later1) ? pair_time_q[1] : pair_time_q[0];
      end else if (|stages_rtr_wait_drop_s2) begin
        drop_time_q <= (stages_rtr_wait_drop_s2[1] && drop_s2_later1) ?
            stages_rtr_item_s2[1].tick_time : stages_rtr_item_s2[0].tick_time;
      end
    end
  end

  assign rtr_st_drop_valid = drop_valid_q;
  assign rtr_st_drop_time = drop_time_q;
  assign rtr_st_drop_busy = drop_valid_q || |pair_valid_q || |direct_valid_q ||
      |(valid_s1 & {item_s1[1].wait_drop, item_s1[0].wait_drop}) ||
      |(stages_rtr_valid_s2 & {stages_rtr_item_s2[1].wait_drop, stages_rtr_item_s2[0].wait_drop});

  assign rtr_wm_valid = wm_valid_q;
  assign rtr_wm_time = wm_time_q;
  assign rtr_wm_pending = pending_q;
  assign rtr_mon_valid = mon_valid_q;
  assign rtr_mon_event = mon_event_q;

endmodule
