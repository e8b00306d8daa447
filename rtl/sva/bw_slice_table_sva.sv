// Slice table checker

module bw_slice_table_sva
  import bw_pkg::*;
  import bw_slice_table_pkg::*;
#(
    parameter int unsigned OpenCopies = 1
) (
    input logic clk,
    input logic rst_n,

    input logic cfg_st_arm_valid,
    input logic st_cfg_arm_done,
    input logic st_cfg_arm_accepted,
    input reason_e st_cfg_arm_reason,
    input run_start_t cfg_st_run,

    input logic st_rtr_open_valid,
    input logic rtr_st_open_ready,
    input win_open_t st_rtr_open,
    input logic st_rtr_close_valid,
    input logic rtr_st_close_ready,
    input slot_t st_rtr_close_slot,
    input link_mask_t st_rtr_next_mask,

    input logic st_bm_rel_valid,
    input release_req_t st_bm_rel,
    input logic bm_st_rel_ready,
    input logic bm_st_rel_done_valid,
    input slot_t bm_st_rel_done_slot,

    input logic st_us_rec_valid,
    input rec_t st_us_rec,
    input logic us_st_rec_ready,
    input logic [NumUplinks-1:0] fmt_st_done_valid,

    // Early dispatch
    input logic bm_st_flush_valid,
    input slot_t bm_st_flush_slot,
    input logic bm_chain_final_valid,
    input chain_final_t bm_chain_final,
    input logic st_fmt_done_valid,
    input slice_done_t st_fmt_done,

    // Tracker ports
    input logic st_wm_run_start,
    input logic st_trig_start,
    input logic st_wm_oldest_valid,
    input wm_slice_t st_wm_oldest,

    // Internal state
    input logic start_fire,
    input slice_id_t oldest_id_q,
    input depth_t oldest_low,
    input slice_id_t dispatch_id,
    input depth_t dispatch_low,
    input slice_id_t next_id_q,
    input slot_t oldest_slot,
    input slot_info_t [NumSlots-1:0] slot_info_q,
    input link_mask_t [NumSlots-1:0] slot_dead_mask_q,
    input depth_t open_count_q,
    input logic window_full,
    input cfg_set_t cur_set_q,

    // Admission
    input slot_mask_t slot_busy,
    input slot_count_t busy_count_q,
    input logic open_fire,
    input logic open_truncated,
    input logic adm_st_overload,
    input cfg_set_t next_set_q,
    input logic st_adm_forced,
    input logic st_adm_drainable,
    input logic drainable_q,
    input slot_state_e [NumSlots-1:0] slot_state_q,
    input link_mask_t [NumSlots-1:0] slot_chain_mask_q,
    input logic drop_q,
    input logic rtr_st_drop_busy,
    input logic running,
    input logic depth_stale_q,
    input logic next_dropped_q,
    input logic next_slot_free,
    input logic next_ready_q,
    input logic next_free_d,
    input logic [OpenCopies-1:0] open_ready_q,
    input slot_mask_t open_ready_slot_q,
    input slot_mask_t open_ready_state_q,
    input logic open_valid_q,
    input slot_t close_slot_q
);

  logic open_take;
  logic close_take;
  logic rec_take;
  logic rel_take;
  logic open_wait;
  logic close_wait;
  logic rec_wait;
  logic rel_wait;
  logic [1:0] arm_valid_past_q;
  win_open_t open_last_q;
  slot_t close_slot_last_q;
  rec_t rec_last_q;
  release_req_t rel_last_q;
  logic arm_valid_past2;

  slice_id_t expect_open_id_q;
  slice_id_t expect_close_id_q;
  slice_id_t expect_dispatch_id_q;
  slice_id_t expect_release_id_q;
  slice_id_t slot_id_q[NumSlots];
  slot_mask_t slot_in_use_q;
  slot_mask_t slot_released_q;
  slot_mask_t slot_flushed_q;
  slot_mask_t slot_handed_q;
  logic rec_grows;
  slot_mask_t slot_triggered;
  slot_mask_t slot_triggered_last_q;
  slice_id_t slot_trig_id_last_q[NumSlots];
  slot_mask_t slot_trig_older;
  logic rec_valid_last_q;
  link_mask_t covered_dead_mask;
  logic next_free_q;
  slot_mask_t slot_drainable;
  logic drainable;

  assign open_take = st_rtr_open_valid && rtr_st_open_ready;
  assign close_take = st_rtr_close_valid && rtr_st_close_ready;
  assign rec_take = st_us_rec_valid && us_st_rec_ready;
  assign rel_take = st_bm_rel_valid && bm_st_rel_ready;
  assign open_wait = st_rtr_open_valid && !rtr_st_open_ready;
  assign close_wait = st_rtr_close_valid && !rtr_st_close_ready;
  assign rec_wait = st_us_rec_valid && !us_st_rec_ready;
  assign rel_wait = st_bm_rel_valid && !bm_st_rel_ready;
  assign arm_valid_past2 = arm_valid_past_q[1];

  // Slice records rise in ID order, with triggered slices passed over
  slice_id_t dispatch_distance;
  assign dispatch_distance = st_us_rec.slice_id - expect_dispatch_id_q;

  // Delay the arm request to its answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_past_q <= '0;
    end else begin
      arm_valid_past_q <= {arm_valid_past_q[0], cfg_st_arm_valid};
    end
  end

  // Follow slice IDs through the window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_open_id_q <= '0;
      expect_close_id_q <= '0;
      expect_dispatch_id_q <= '0;
      expect_release_id_q <= '0;
    end else if (start_fire) begin
      expect_open_id_q <= cfg_st_run.first_slice_id;
      expect_close_id_q <= cfg_st_run.first_slice_id;
      expect_dispatch_id_q <= cfg_st_run.first_slice_id;
      expect_release_id_q <= cfg_st_run.first_slice_id;
    end else begin
      if (open_take) expect_open_id_q <= expect_open_id_q + 1'b1;
      if (close_take) expect_close_id_q <= expect_close_id_q + 1'b1;
      if (rec_take && !st_us_rec.is_event) expect_dispatch_id_q <= st_us_rec.slice_id + 1'b1;
      if (rel_take) expect_release_id_q <= expect_release_id_q + 1'b1;
    end
  end

  // Keep last cycle's payloads
  always_ff @(posedge clk) begin
    open_last_q <= st_rtr_open;
    close_slot_last_q <= st_rtr_close_slot;
    rec_last_q <= st_us_rec;
    rel_last_q <= st_bm_rel;
  end

  always_ff @(posedge clk) begin
    if (open_take) begin
      slot_id_q[st_rtr_open.slot] <= st_rtr_open.slice_id;
    end
  end

  // Mark slots from open to release done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_in_use_q   <= '0;
      slot_released_q <= '0;
    end else begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (open_take && (st_rtr_open.slot == SlotW'(slot))) begin
          slot_in_use_q[slot] <= 1'b1;
        end else if (bm_st_rel_done_valid && (bm_st_rel_done_slot == SlotW'(slot))) begin
          slot_in_use_q[slot] <= 1'b0;
        end
        if (rel_take && (st_bm_rel.slot == SlotW'(slot))) begin
          slot_released_q[slot] <= 1'b1;
        end else if (bm_st_rel_done_valid && (bm_st_rel_done_slot == SlotW'(slot))) begin
          slot_released_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Follow flushes and early handovers per slot, from open to the next open
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_flushed_q <= '0;
      slot_handed_q  <= '0;
    end else begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (open_take && (st_rtr_open.slot == SlotW'(slot))) begin
          slot_flushed_q[slot] <= 1'b0;
          slot_handed_q[slot]  <= 1'b0;
        end else begin
          if (bm_st_flush_valid && (bm_st_flush_slot == SlotW'(slot))) begin
            slot_flushed_q[slot] <= 1'b1;
          end
          if (rec_take && st_us_rec.early && (st_us_rec.slot == SlotW'(slot))) begin
            slot_handed_q[slot] <= 1'b1;
          end else if (st_fmt_done_valid && (st_fmt_done.slot == SlotW'(slot))) begin
            slot_handed_q[slot] <= 1'b0;
          end
        end
      end
    end
  end

  // An early record waiting for a lane may only gain final chains, or turn into an ordinary
  // record when its slice completes
  assign rec_grows = rec_last_q.early &&
      ((st_us_rec.chain_mask & rec_last_q.chain_mask) == rec_last_q.chain_mask) &&
      ({st_us_rec.is_event, st_us_rec.slot, st_us_rec.slice_id, st_us_rec.epoch,
        st_us_rec.start, st_us_rec.ticks, st_us_rec.mode, st_us_rec.uplinks,
        st_us_rec.link_mask} ==
       {rec_last_q.is_event, rec_last_q.slot, rec_last_q.slice_id, rec_last_q.epoch,
        rec_last_q.start, rec_last_q.ticks, rec_last_q.mode, rec_last_q.uplinks,
        rec_last_q.link_mask});

  // An early record is a streaming slice record, never one of a triggered epoch or an event
  a_early_streaming :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_us_rec_valid && st_us_rec.early |-> !st_us_rec.is_event &&
                                          (st_us_rec.mode == MODE_STREAMING))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Mark the slots that hold a slice of a triggered epoch
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_triggered
    assign slot_triggered[slot] = slot_busy[slot] && (slot_info_q[slot].set.mode == MODE_TRIGGERED);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_last_q <= 1'b0;
      slot_triggered_last_q <= '0;
    end else begin
      rec_valid_last_q <= st_us_rec_valid;
      slot_triggered_last_q <= slot_triggered;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      slot_trig_id_last_q[slot] <= slot_info_q[slot].slice_id;
    end
  end

  // Compare each triggered slice of the load cycle with the slice loaded early
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_trig_older
    slice_id_t distance;
    assign distance = slot_trig_id_last_q[slot] - st_us_rec.slice_id;
    assign slot_trig_older[slot] = slot_triggered_last_q[slot] && distance[SliceIdW-1];
  end

  // No record is loaded early while a slice of a triggered epoch older than it is in the table
  a_early_no_triggered_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_us_rec_valid && st_us_rec.early && !rec_valid_last_q |-> (slot_trig_older == '0))
  else bw_sva_pkg::fail($sformatf("%m"));

  // An early record is handed over only while its slice is incomplete
  a_early_incomplete :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_take && st_us_rec.early |-> !slot_flushed_q[st_us_rec.slot])
  else bw_sva_pkg::fail($sformatf("%m"));

  // A done event follows the flush and an earlier early handover, once per handover
  a_done_after_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_fmt_done_valid |-> slot_flushed_q[st_fmt_done.slot])
  else bw_sva_pkg::fail($sformatf("%m"));

  a_done_once_per_handover :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_fmt_done_valid |-> slot_handed_q[st_fmt_done.slot])
  else bw_sva_pkg::fail($sformatf("%m"));

  // Every handed-over early record gets its done event within a cycle of the flush
  a_done_for_every_handover :
  assert property (@(posedge clk) disable iff (!rst_n)
    bm_st_flush_valid && slot_handed_q[bm_st_flush_slot] |=>
      st_fmt_done_valid && (st_fmt_done.slot == $past(
      bm_st_flush_slot
  )))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Chains become final only before their slice is complete, so a done event follows them all
  a_final_before_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    bm_chain_final_valid |-> !slot_flushed_q[bm_chain_final.slot] &&
                             !(bm_st_flush_valid && (bm_st_flush_slot == bm_chain_final.slot)))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Window depth
  a_open_count_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) open_count_q <= cur_set_q.depth)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The registered full flag matches the count and the depth of the next set
  a_window_full_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_full == (open_count_q >= next_set_q.depth))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Collect the links dead at the close of every slice an event covers
  always_comb begin
    covered_dead_mask = '0;
    for (int count = 0; count < NumSlots; count++) begin
      if (slot_count_t'(count) < st_us_rec.slot_count) begin
        covered_dead_mask = covered_dead_mask | slot_dead_mask_q[st_us_rec.slot+SlotW'(count)];
      end
    end
  end

  // A slice record names only dead links of its own mask. An event can straddle two epochs, so
  // its dead links are those of its covered slices, whatever the mask of the slice holding T.
  a_slice_dead_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_us_rec_valid && !st_us_rec.is_event |-> (st_us_rec.dead_mask & ~st_us_rec.link_mask) == '0)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_event_dead_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_us_rec_valid && st_us_rec.is_event |-> st_us_rec.dead_mask == covered_dead_mask)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Opens and closes in ID order, oldest first
  a_open_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_take |-> st_rtr_open.slice_id == expect_open_id_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_open_slot_matches_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_take |-> st_rtr_open.slot == st_rtr_open.slice_id[SlotW-1:0])
  else bw_sva_pkg::fail($sformatf("%m"));

  a_close_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    close_take |-> (expect_close_id_q != expect_open_id_q) &&
                   (slot_id_q[st_rtr_close_slot] == expect_close_id_q))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Dispatch, early records included, and release in ID order
  a_dispatch_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rec_take && !st_us_rec.is_event) |-> !dispatch_distance[SliceIdW-1] &&
                                          (st_us_rec.slot == st_us_rec.slice_id[SlotW-1:0]))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_take |-> st_bm_rel.slot == expect_release_id_q[SlotW-1:0])
  else bw_sva_pkg::fail($sformatf("%m"));

  // Slot reuse only after release done
  a_open_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_take |-> !slot_in_use_q[st_rtr_open.slot])
  else bw_sva_pkg::fail($sformatf("%m"));

  a_release_done_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    bm_st_rel_done_valid |-> slot_released_q[bm_st_rel_done_slot])
  else bw_sva_pkg::fail($sformatf("%m"));

  // Handshakes hold until taken
  a_open_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_wait |=> st_rtr_open_valid && (st_rtr_open == open_last_q))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_close_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    close_wait |=> st_rtr_close_valid && (st_rtr_close_slot == close_slot_last_q))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_rec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_wait |=> st_us_rec_valid && ((st_us_rec == rec_last_q) || rec_grows))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_wait |=> st_bm_rel_valid && (st_bm_rel == rel_last_q))
  else bw_sva_pkg::fail($sformatf("%m"));

  // One answer per arm request, two cycles later
  a_arm_answered :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_st_arm_valid |-> ##2 st_cfg_arm_done)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_arm_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n) st_cfg_arm_done |-> arm_valid_past2)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_arm_accept_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_cfg_arm_done |-> st_cfg_arm_accepted == (st_cfg_arm_reason == REASON_NONE))
  else bw_sva_pkg::fail($sformatf("%m"));

  // A lane completes at most once in NumUplinks cycles, so its queued completion is taken first
  for (genvar lane = 0; lane < NumUplinks; lane++) begin : g_lane
    a_done_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
      fmt_st_done_valid[lane] |=> !fmt_st_done_valid[lane] [* NumUplinks])
    else bw_sva_pkg::fail($sformatf("%m"));
  end

  // Busy slots are counted, not searched
  a_busy_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(busy_count_q) == $countones(slot_busy))
  else bw_sva_pkg::fail($sformatf("%m"));

  // A slice opening under overload with the TRUNCATE policy is truncated
  a_truncate_at_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_fire && adm_st_overload && next_set_q.policy == POLICY_TRUNCATE |-> open_truncated)
  else bw_sva_pkg::fail($sformatf("%m"));

  // A forced close only while nothing closed can drain. The event reaches the port a cycle
  // after the close decision.
  a_forced_needs_no_drain :
  assert property (@(posedge clk) disable iff (!rst_n) st_adm_forced |-> $past(!st_adm_drainable))
  else bw_sva_pkg::fail($sformatf("%m"));

  // While overload is set and the window is full, waiting hits are dropped under TRUNCATE, and
  // under either policy while the next slice is truncated by an earlier drop. An open on its way
  // to the router stops the drops only when its slice is not truncated.
  a_drop_when_window_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    running && adm_st_overload &&
    ((cur_set_q.policy == POLICY_TRUNCATE) || next_dropped_q) &&
    (open_count_q >= next_set_q.depth) && !depth_stale_q &&
    !(st_rtr_open_valid && !st_rtr_open.truncated) |=> drop_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Waiting hits are dropped only while the next slice cannot open
  a_drop_only_when_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) drop_q |-> $past(
      running && adm_st_overload && ((open_count_q >= next_set_q.depth) || !next_slot_free)
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The free flag of the next slot, taken a cycle ahead, is exact whenever an open can fire
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_free_q <= 1'b0;
    end else begin
      next_free_q <= next_free_d;
    end
  end

  a_next_free_exact :
  assert property (@(posedge clk) disable iff (!rst_n) next_ready_q |-> next_free_q == next_slot_free)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_no_open_while_dropping :
  assert property (@(posedge clk) disable iff (!rst_n) open_fire |-> !drop_q && !rtr_st_drop_busy)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The tracker's start and oldest slice copies match the table in every cycle
  a_start_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    (st_wm_run_start == start_fire) && (st_trig_start == start_fire))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_oldest_valid_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_wm_oldest_valid == (oldest_id_q != next_id_q))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_oldest_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (st_wm_oldest.slice_id == oldest_id_q) &&
    (!st_wm_oldest_valid ||
     ((st_wm_oldest.start == slot_info_q[oldest_slot].start) &&
      (st_wm_oldest.ticks == slot_info_q[oldest_slot].set.slice_ticks) &&
      (st_wm_oldest.link_mask == slot_info_q[oldest_slot].set.link_mask))))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The router's copies of the open flag and the close slot match the window in every cycle
  a_router_port_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    (st_rtr_open_valid == open_valid_q) && (st_rtr_close_slot == close_slot_q))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The candidate's copies of the low dispatch and oldest ID bits match the IDs in every cycle
  a_low_id_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    (oldest_low == depth_t'(oldest_id_q)) && (dispatch_low == depth_t'(dispatch_id)))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Both copies of the drain flag match the slot states in every cycle. A closed slice can
  // drain while it is closing or still holds a chain.
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_drainable
    assign slot_drainable[slot] = (slot_state_q[slot] == SLOT_CLOSING) ||
        (((slot_state_q[slot] == SLOT_COMPLETE) || (slot_state_q[slot] == SLOT_DISPATCHED) ||
          (slot_state_q[slot] == SLOT_RELEASING)) && (slot_chain_mask_q[slot] != '0));
  end

  assign drainable = |slot_drainable;

  a_drainable_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (st_adm_drainable == drainable) && (drainable_q == drainable))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The open decision formed a cycle ahead matches its terms in every cycle
  a_open_ready_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    (open_ready_q == {OpenCopies{running && next_ready_q && !st_rtr_open_valid && !window_full &&
                        next_free_q && !drop_q}}) &&
    (open_ready_slot_q == (open_ready_q[0] ? slot_mask_t'(1) << next_id_q[SlotW-1:0] : '0)) &&
    (open_ready_state_q == open_ready_slot_q))
  else bw_sva_pkg::fail($sformatf("%m"));

  // A slice opens only into a free slot
  a_open_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_fire |-> slot_state_q[next_id_q[SlotW-1:0]] == SLOT_FREE)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The router's copy of the next link mask matches the set in every cycle
  a_next_mask_copy :
  assert property (@(posedge clk) disable iff (!rst_n) st_rtr_next_mask == next_set_q.link_mask)
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_slice_table bw_slice_table_sva #(
    .OpenCopies(OpenCopies)
) u_bw_slice_table_sva (
    .clk(clk),
    .rst_n(local_rst_n),
    .cfg_st_arm_valid(cfg_st_arm_valid),
    .st_cfg_arm_done(st_cfg_arm_done),
    .st_cfg_arm_accepted(st_cfg_arm_accepted),
    .st_cfg_arm_reason(st_cfg_arm_reason),
    .cfg_st_run(start_run_q),
    .st_rtr_open_valid(st_rtr_open_valid),
    .rtr_st_open_ready(rtr_st_open_ready),
    .st_rtr_open(st_rtr_open),
    .st_rtr_close_valid(st_rtr_close_valid),
    .rtr_st_close_ready(rtr_st_close_ready),
    .st_rtr_close_slot(st_rtr_close_slot),
    .st_rtr_next_mask(st_rtr_next_mask),
    .st_bm_rel_valid(st_bm_rel_valid),
    .st_bm_rel(st_bm_rel),
    .bm_st_rel_ready(bm_st_rel_ready),
    .bm_st_rel_done_valid(bm_st_rel_done_valid),
    .bm_st_rel_done_slot(bm_st_rel_done_slot),
    .st_us_rec_valid(st_us_rec_valid),
    .st_us_rec(st_us_rec),
    .us_st_rec_ready(us_st_rec_ready),
    .fmt_st_done_valid(fmt_st_done_valid),
    .bm_st_flush_valid(bm_st_flush_valid),
    .bm_st_flush_slot(bm_st_flush_slot),
    .bm_chain_final_valid(bm_chain_final_valid),
    .bm_chain_final(bm_chain_final),
    .st_fmt_done_valid(st_fmt_done_valid),
    .st_fmt_done(st_fmt_done),
    .st_wm_run_start(st_wm_run_start),
    .st_trig_start(st_trig_start),
    .st_wm_oldest_valid(st_wm_oldest_valid),
    .st_wm_oldest(st_wm_oldest),
    .start_fire(start_fire),
    .oldest_id_q(u_window.oldest_id_q),
    .oldest_low(oldest_low),
    .dispatch_id(dispatch_id),
    .dispatch_low(dispatch_low),
    .next_id_q(next_id_q),
    .oldest_slot(oldest_slot),
    .slot_info_q(slot_info_q),
    .slot_dead_mask_q(slot_dead_mask_q),
    .open_count_q(open_count_q),
    .window_full(window_full),
    .cur_set_q(cur_set_q),
    .slot_busy(slot_busy),
    .busy_count_q(busy_count_q),
    .open_fire(open_fire),
    .open_truncated(open_truncated),
    .adm_st_overload(adm_st_overload),
    .next_set_q(next_set_q),
    .st_adm_forced(st_adm_forced),
    .st_adm_drainable(st_adm_drainable),
    .drainable_q(drainable_q),
    .slot_state_q(slot_state_q),
    .slot_chain_mask_q(slot_chain_mask_q),
    .drop_q(drop_q),
    .rtr_st_drop_busy(rtr_st_drop_busy),
    .running(running),
    .depth_stale_q(depth_stale_q),
    .next_dropped_q(next_dropped_q),
    .next_slot_free(next_slot_free),
    .next_ready_q(next_ready_q),
    .next_free_d(next_free_d),
    .open_ready_q(open_ready_q),
    .open_ready_slot_q(open_ready_slot_q),
    .open_ready_state_q(open_ready_state_q),
    .open_valid_q(open_valid_q),
    .close_slot_q(close_slot_q)
);
