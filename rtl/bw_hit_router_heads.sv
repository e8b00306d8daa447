// Hit router link heads

module bw_hit_router_heads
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

    // Run and window state
    input logic rtr_heads_alive,
    input logic rtr_heads_running,
    input logic rtr_heads_running_next,
    input link_mask_t rtr_heads_next_mask,
    input link_mask_t rtr_heads_window_union,
    input link_mask_t rtr_heads_union_next,
    input tick_time_t rtr_heads_window_end,
    input logic rtr_heads_window_update,
    input logic rtr_heads_window_changing,
    input logic rtr_heads_mask_changing,
    input window_tag_t rtr_heads_view_tag,
    input logic rtr_heads_newest_valid,
    input slice_ticks_t rtr_heads_newest_ticks,

    // Armed commit
    input logic rtr_heads_target_armed,
    input logic rtr_heads_target_known,
    input logic rtr_heads_target_bound_valid,
    input logic rtr_heads_target_changing,
    input tick_time_t [CursorCopies-1:0] rtr_heads_target_start,
    input tick_time_t [CursorCopies-1:0] rtr_heads_target_cursor_start,
    input link_mask_t rtr_heads_armed_mask,
    input logic rtr_heads_armed_hold,

    // Crowded live links under HOLD, and the end of the oldest open slices that they guard
    input link_mask_t rtr_heads_crowded,
    input tick_time_t rtr_heads_hold_bound,
    input logic rtr_heads_hold_at_end,
    input logic rtr_heads_open_pending,

    // Arbiter side
    input logic [NumLinks-1:0] rtr_heads_pop,
    input logic rtr_heads_drop_ok_next,
    input logic [NumLinks-1:0] rtr_heads_in_flight_next,
    output logic [NumLinks-1:0] heads_rtr_valid,
    output rx_item_t [NumLinks-1:0] heads_rtr_item,
    output logic [NumLinks-1:0] heads_rtr_waiting,
    output logic [NumLinks-1:0] heads_rtr_eligible,
    output logic [NumLinks-1:0] heads_rtr_droppable,
    output logic [NumLinks-1:0] heads_rtr_far_waiting,

    // Slide requests, waiting links and the wait rule of an armed HOLD set
    output logic rtr_st_beyond,
    output logic rtr_st_far,
    output window_tag_t rtr_st_beyond_tag,
    output logic rtr_st_depth_hold,
    output link_mask_t rtr_adm_waiting,
    output link_mask_t rtr_adm_armed_hold
);

  logic [NumLinks-1:0] head_valid_q;
  rx_item_t [NumLinks-1:0] head_item_q;
  logic [NumLinks-1:0] head_load;
  logic [NumLinks-1:0] head_beyond_q;
  logic [NumLinks-1:0] head_beyond_d;
  logic [NumLinks-1:0] head_fresh_q;
  logic [NumLinks-1:0] head_fresh_d;
  logic [NumLinks-1:0] head_waiting_q;
  logic [NumLinks-1:0] head_waiting_d;
  logic [NumLinks-1:0] eligible_q;
  logic [NumLinks-1:0] eligible_d;
  logic [NumLinks-1:0] droppable_q;
  logic [NumLinks-1:0] droppable_d;
  logic [NumLinks-1:0] wait_q;
  logic [NumLinks-1:0] wait_d;
  logic [NumLinks-1:0] undecided_q;
  logic [NumLinks-1:0] undecided_d;
  logic [NumLinks-1:0] by_armed_d;
  logic [NumLinks-1:0] armed_hold_d;
  logic hold_armed_q;
  logic [NumLinks-1:0] lag_q;
  logic [NumLinks-1:0] overflowed_q;
  link_mask_t waiting_q;
  window_tag_t head_tag_q;
  link_mask_t slide_links;
  logic beyond_d;
  logic beyond_q;

  // Far slide requests
  logic view_steady;
  logic [OffsetW:0] far_low;
  logic [OffsetW-1:0] far_low_q;
  logic [OffsetW-1:0] far_middle_q;
  logic [OffsetW-1:0] far_middle_inc_q;
  logic [TimeW-2*OffsetW-1:0] far_high_q;
  logic [TimeW-2*OffsetW-1:0] far_high_inc_q;
  tick_time_t [CursorCopies-1:0] far_end;
  logic far_end_ok_q;
  logic [NumLinks-1:0] head_far_q;
  logic [NumLinks-1:0] far_fresh_q;
  link_mask_t far_links;
  logic far_d;
  logic far_q;

  // Window-depth close gate
  logic [NumLinks-1:0] head_early_q;
  link_mask_t guard_links;
  logic depth_hold_q;
  logic [1:0] opened_q;
  logic at_end_q;
  logic open_hold_q;
  logic credit_hold_q;

  // Load link heads
  for (genvar link = 0; link < NumLinks; link++) begin : g_head
    assign rtr_rx_ready[link] = rtr_heads_alive && !head_valid_q[link];
    assign head_load[link] = rx_rtr_valid[link] && rtr_rx_ready[link];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q[link] <= 1'b0;
      end else if (head_load[link] || rtr_heads_pop[link]) begin
        head_valid_q[link] <= head_load[link];
      end
    end

    always_ff @(posedge clk) begin
      if (head_load[link]) begin
        head_item_q[link] <= rx_rtr_item[link];
      end
    end

    // Compare the head with the window end. The flag is fresh only when neither the head nor the
    // window changed since it was computed.
    assign head_beyond_d[link] =
        time_at_or_after(head_item_q[link].tick_time, rtr_heads_window_end);
    assign head_fresh_d[link] = head_valid_q[link] && !rtr_heads_pop[link] &&
        !rtr_heads_window_update && !rtr_heads_target_changing && !rtr_heads_mask_changing;

    // A head beyond the window waits while running, unless no slice can ever take its link or
    // waiting hits are being dropped. A head whose slice may open with an armed HOLD set is never
    // dropped, so it keeps waiting and the wait rule holds its link.
    assign armed_hold_d[link] = by_armed_d[link] && rtr_heads_armed_hold;
    assign head_waiting_d[link] = head_beyond_d[link] && rtr_heads_running_next &&
        (wait_d[link] || rtr_heads_union_next[link]);

    // Register the wait flag and both arbiter requests from the next state of their terms, so the
    // searches start from flops. A fresh head is still valid in the next cycle.
    assign eligible_d[link] = head_fresh_d[link] && !(head_beyond_d[link] && undecided_d[link]) &&
        (!head_waiting_d[link] || (rtr_heads_drop_ok_next && !armed_hold_d[link]));
    assign droppable_d[link] = head_fresh_d[link] && head_waiting_d[link] && !undecided_d[link] &&
        !armed_hold_d[link] && !rtr_heads_in_flight_next[link];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_beyond_q[link] <= 1'b0;
        wait_q[link] <= 1'b0;
        undecided_q[link] <= 1'b0;
        head_fresh_q[link] <= 1'b0;
        head_waiting_q[link] <= 1'b0;
        eligible_q[link] <= 1'b0;
        droppable_q[link] <= 1'b0;
      end else begin
        head_beyond_q[link] <= head_beyond_d[link];
        wait_q[link] <= wait_d[link];
        undecided_q[link] <= undecided_d[link];
        head_fresh_q[link] <= head_fresh_d[link];
        head_waiting_q[link] <= head_waiting_d[link];
        eligible_q[link] <= eligible_d[link];
        droppable_q[link] <= droppable_d[link];
      end
    end

    // Compare the head with the far end in the same way, one cycle behind the end itself
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_far_q[link]  <= 1'b0;
        far_fresh_q[link] <= 1'b0;
      end else begin
        head_far_q[link] <= time_at_or_after(head_item_q[link].tick_time, far_end[link/CursorGroupLinks]);
        far_fresh_q[link] <= head_valid_q[link] && !rtr_heads_pop[link] && view_steady &&
            far_end_ok_q;
      end
    end

    // Compare the head with the end of the oldest open slices. A head before the window counts
    // too, but it is stale and leaves at its next grant. The flag keeps its value while the head
    // register refills after a pop, because the next item of the link is no older, and clears
    // once the receiver is empty.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_early_q[link] <= 1'b0;
      end else if (head_valid_q[link]) begin
        head_early_q[link] <=
            !time_at_or_after(head_item_q[link].tick_time, rtr_heads_hold_bound);
      end else if (!rx_rtr_valid[link]) begin
        head_early_q[link] <= 1'b0;
      end
    end

    // Judge a head beyond the window by the mask its own slice opens with, the armed commit's
    // from the commit's target on. The search for the target's start only moves forward, so a
    // head before the slice it has reached is judged at once. A later head whose link only one of
    // the two masks has is held back until the search ends, because its outcome depends on it.
    // The judgement is registered with the head compare, and a changed mask clears the freshness.
    // Each head is compared with the target's start and with the search's start apart, so the
    // known flag selects one bit after the compares rather than 48 bits ahead of 24 of them. The
    // search's start comes from the copy kept for the head's group of links.
    // A head that the armed set may judge is also flagged when that set's policy is HOLD, so it
    // is not dropped under a TRUNCATE window.
    always_comb begin
      logic at_target;
      logic at_cursor;
      at_target = time_at_or_after(head_item_q[link].tick_time,
                                   rtr_heads_target_start[link/CursorGroupLinks]);
      at_cursor = time_at_or_after(head_item_q[link].tick_time,
                                   rtr_heads_target_cursor_start[link/CursorGroupLinks]);
      wait_d[link] = rtr_heads_next_mask[link];
      undecided_d[link] = 1'b0;
      by_armed_d[link] = 1'b0;
      if (rtr_heads_target_armed && rtr_heads_target_known && at_target) begin
        wait_d[link] = rtr_heads_armed_mask[link];
        by_armed_d[link] = 1'b1;
      end else if (rtr_heads_target_armed && !rtr_heads_target_known &&
                   (at_cursor || !rtr_heads_target_bound_valid)) begin
        wait_d[link] = rtr_heads_next_mask[link] || rtr_heads_armed_mask[link];
        undecided_d[link] = rtr_heads_next_mask[link] != rtr_heads_armed_mask[link];
        by_armed_d[link] = 1'b1;
      end
    end

    assign heads_rtr_waiting[link] = head_waiting_q[link];
    assign heads_rtr_eligible[link] = eligible_q[link];
    assign heads_rtr_droppable[link] = droppable_q[link];

    // Flag a waiting head past the far end for the close spacing. The compare may be a cycle
    // old, which only shifts when the spacing starts again.
    assign heads_rtr_far_waiting[link] = head_valid_q[link] && heads_rtr_waiting[link] &&
        head_far_q[link];
  end

  // Ask for a slide for every waiting head, by the next slice's mask, an open slice's mask or the
  // mask its own slice opens with. A link that an armed commit adds back may be in no open
  // slice's mask, and a link that it removes may be in no mask but an open slice's, and with
  // every other link dead nothing else would move the window. A head still waiting for the target
  // search asks only by the next slice's mask or an open slice's mask until it is judged.
  assign slide_links = rtr_heads_next_mask | rtr_heads_window_union | (wait_q & ~undecided_q);

  // Hold window-depth closes back while a crowded live link under HOLD has its head in the oldest
  // open slices. Another link's items far ahead would otherwise close the slice under that head,
  // and the hits still in its receiver would be stale. The link is still granted, so the gate
  // lifts once its receiver has drained to 12 entries or its head has moved on, and a link
  // asking for the close meanwhile waits and is held by admission's wait rule.
  assign guard_links = rtr_heads_crowded & head_early_q;

  // With three or fewer slices in the copy the bound is the window end, and a new end reaches
  // the gate two cycles after the slide compares. Hold the slide requests for those two cycles
  // after an open while a link is crowded, or they could close the new slice before the gate
  // sees its end. On a far credit the table closes a slice as soon as it opens, up to two slices
  // ahead of the copy, so drop the credit while a crowded head lies short of the far end.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_hold_q <= 1'b0;
      opened_q <= '0;
      at_end_q <= 1'b0;
      open_hold_q <= 1'b0;
      credit_hold_q <= 1'b0;
    end else begin
      depth_hold_q <= |guard_links;
      opened_q <= {opened_q[0], rtr_heads_open_pending};
      at_end_q <= rtr_heads_hold_at_end;
      open_hold_q <= |guard_links || (at_end_q && |opened_q && |rtr_heads_crowded);
      credit_hold_q <= |guard_links || (at_end_q && |(rtr_heads_crowded & ~head_far_q));
    end
  end

  // Tag the request with the window view it was computed against. The head flags were formed a
  // cycle before the mask is used, so the request is only raised when the view did not change in
  // between, and the slice table ignores it once its own tag has moved on.
  assign beyond_d = rtr_heads_alive && rtr_heads_running &&
      |(head_valid_q & head_fresh_q & head_beyond_q & slide_links) &&
      !rtr_heads_window_changing && (head_tag_q == rtr_heads_view_tag) && !open_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_tag_q <= '0;
      beyond_q   <= 1'b0;
    end else begin
      head_tag_q <= rtr_heads_view_tag;
      beyond_q   <= beyond_d;
    end
  end

  // Form the window end after FarSlices more opens of the newest slice's length. With no commit
  // armed every slice up to the far end opens with that length, so a head at or after it stays
  // beyond the window for that many opens. The low part is added and both values of the upper
  // parts are registered with their carries, which pick them after the flops. Picking them
  // ahead of the flops lets synthesis fold the pick into one long carry chain.
  assign view_steady = !rtr_heads_window_update && !rtr_heads_target_changing &&
      !rtr_heads_mask_changing;
  assign far_low = {1'b0, rtr_heads_window_end[OffsetW-1:0]} +
      ((OffsetW + 1)'(rtr_heads_newest_ticks) << FarShift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_low_q <= '0;
      far_middle_q <= '0;
      far_middle_inc_q <= '0;
      far_high_q <= '0;
      far_high_inc_q <= '0;
      far_end_ok_q <= 1'b0;
    end else begin
      far_low_q <= far_low[OffsetW-1:0];
      far_middle_q <= rtr_heads_window_end[2*OffsetW-1:OffsetW];
      far_middle_inc_q <= rtr_heads_window_end[2*OffsetW-1:OffsetW] + 1'b1;
      far_high_q <= rtr_heads_window_end[TimeW-1:2*OffsetW];
      far_high_inc_q <= rtr_heads_window_end[TimeW-1:2*OffsetW] + 1'b1;
      far_end_ok_q <= view_steady && rtr_heads_newest_valid && !rtr_heads_target_armed;
    end
  end

  // Keep both carries and the far end apart for each group of heads. One carry flop would
  // otherwise select every upper bit of the end ahead of all 24 compares.
  for (genvar copy = 0; copy < CursorCopies; copy++) begin : g_far_copy
    (* keep *) logic middle_carry_q;
    (* keep *) logic high_carry_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        middle_carry_q <= 1'b0;
        high_carry_q <= 1'b0;
      end else begin
        middle_carry_q <= far_low[OffsetW];
        high_carry_q <= far_low[OffsetW] && &rtr_heads_window_end[2*OffsetW-1:OffsetW];
      end
    end

    assign far_end[copy] = {
      high_carry_q ? far_high_inc_q : far_high_q,
      middle_carry_q ? far_middle_inc_q : far_middle_q,
      far_low_q
    };
  end

  // Ask for a far slide only by the next slice's mask, which stays as it is while no commit is
  // armed, so the request still holds after the window has moved
  assign far_links = rtr_heads_next_mask & wait_q & ~undecided_q;
  assign far_d = rtr_heads_alive && rtr_heads_running &&
      |(head_valid_q & far_fresh_q & head_far_q & far_links) && !rtr_heads_target_armed &&
      !rtr_heads_window_changing && (head_tag_q == rtr_heads_view_tag) && !depth_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_q <= 1'b0;
    end else begin
      far_q <= far_d;
    end
  end

  assign rtr_st_beyond = beyond_q;
  assign rtr_st_far = far_q;
  assign rtr_st_beyond_tag = head_tag_q;
  assign rtr_st_depth_hold = credit_hold_q;

  // Track the links whose items wait beyond the window, for admission. A link counts while it is
  // in the next slice's mask, an open slice's mask or an armed commit's mask, so a link that a
  // commit adds back or removes keeps overload set while it waits.
  for (genvar link = 0; link < NumLinks; link++) begin : g_lag
    // Remember an overflow until the receiver runs empty. The items it lost may lie beyond the
    // window, so until then a head inside the window does not show that the link caught up.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        overflowed_q[link] <= 1'b0;
      end else if (rx_rtr_overflow[link]) begin
        overflowed_q[link] <= 1'b1;
      end else if (!head_valid_q[link] && !rx_rtr_valid[link]) begin
        overflowed_q[link] <= 1'b0;
      end
    end

    // Count a link as waiting from a head beyond the window to a later head inside it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lag_q[link] <= 1'b0;
      end else if (!rtr_heads_running) begin
        lag_q[link] <= 1'b0;
      end else if (head_valid_q[link] && head_fresh_q[link]) begin
        lag_q[link] <= head_beyond_q[link] || (lag_q[link] && overflowed_q[link]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= lag_q & (rtr_heads_next_mask | rtr_heads_window_union | rtr_heads_armed_mask);
    end
  end

  // Register the armed HOLD set for admission, whose wait rule then covers every link
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_armed_q <= 1'b0;
    end else begin
      hold_armed_q <= rtr_heads_armed_hold;
    end
  end

  assign rtr_adm_waiting = waiting_q;
  assign rtr_adm_armed_hold = {NumLinks{hold_armed_q}};
  assign heads_rtr_valid = head_valid_q;
  assign heads_rtr_item  = head_item_q;

endmodule
