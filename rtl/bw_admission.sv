// Admission control

module bw_admission
  import bw_pkg::*;
#(
    localparam int unsigned RxLevelW = $clog2(RxFifoDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Buffer occupancy
    input page_count_t bm_adm_used,

    // Slice table view, taken from the newest open slice
    input logic st_adm_active,
    input cfg_set_t st_adm_set,
    input slot_count_t st_adm_free_slots,
    input logic st_adm_drainable,
    input logic st_adm_truncated,
    input logic st_adm_forced,
    input logic st_adm_drop_ahead,

    // Links with items waiting beyond the newest open slice, every link while a HOLD set is armed,
    // and the dead links, whose waits do not keep overload set
    input link_mask_t rtr_adm_waiting,
    input link_mask_t rtr_adm_armed_hold,
    input link_mask_t wm_adm_dead,

    // Links that have passed the oldest open slice's end
    input link_mask_t wm_adm_passed,

    // Receiver buffer fill levels, registered in each receiver
    input logic [NumLinks-1:0][RxLevelW-1:0] rx_adm_level,

    // Overload and forced close to the slice table
    output logic adm_st_overload,
    output logic adm_st_force,

    // Front-end hold, registered at the port
    output link_mask_t fe_hold,

    // Crowded live links under HOLD, to the router's window-depth close gate
    output link_mask_t adm_rtr_crowded,

    // Status and events
    output logic adm_cfg_overload,
    output link_mask_t adm_cfg_hold,
    output adm_events_t adm_mon_events
);

  logic local_rst_n;

  // Register the core reset inside the unit
  bw_reset_stage u_reset_stage (
      .clk(clk),
      .rst_n(rst_n),
      .rst_stage_n(local_rst_n)
  );

  // Smallest slice length for each value of ceil(80 / L), the slices that can open while a
  // front end reacts to hold
  localparam int unsigned FrontEndReactionTicks = 80;
  localparam int unsigned TicksForOne = FrontEndReactionTicks;
  localparam int unsigned TicksForTwo = (FrontEndReactionTicks + 1) / 2;
  localparam int unsigned TicksForThree = (FrontEndReactionTicks + 2) / 3;
  localparam int unsigned TicksForFour = (FrontEndReactionTicks + 3) / 4;

  // A forced close waits until nothing has drained for this many cycles, so the page count that
  // overload follows already holds the pages the last draining slice gave back
  localparam int unsigned DrainSettleCycles = 8;

  // Overload clears only after no live link has waited for this many cycles. A link stops
  // waiting when one of its items is found inside the window, and its next item, which may lie
  // beyond it, is compared a few cycles later, so a short quiet spell does not show that the
  // window has caught up.
  localparam int unsigned WaitSettleCycles = 16;
  localparam int unsigned WaitCountW = $clog2(WaitSettleCycles + 1);

  // Under HOLD a link that has waited beyond the window in each of this many cycles is held on
  // its own. A normal wait, for the next slice to open or one window-depth close, is far shorter,
  // so only a link that runs ahead of a lagging window is held.
  localparam int unsigned WaitHoldCycles = 64;
  localparam int unsigned WaitRunW = $clog2(WaitHoldCycles);

  // A held link is released only at or below this fill level. The free entries take a front
  // end's largest burst of 24 words plus the words already on their way while hold falls.
  localparam int unsigned ResumeLevel = 12;

  // Under TRUNCATE a waiting link above this fill level sets overload before its receiver overflows
  localparam int unsigned FullWaitLevel = 96;

  // Threshold compares
  logic active_s1;
  logic high_reached_s1;
  logic below_low_s1;
  logic slots_low_s1;
  logic drop_ahead_s1;
  logic full_wait_s1;
  link_mask_t rx_full;
  logic [WaitCountW-1:0] unwaited_s1;
  link_mask_t waiting_live;
  logic wait_settled;
  slot_count_t reserve;

  // Overload and hold
  logic overload_q;
  logic overload_d;
  logic force_q;
  logic [DrainSettleCycles-2:0] undrained_q;
  link_mask_t hold_q;
  link_mask_t hold_d;
  link_mask_t rx_crowded;
  link_mask_t crowded_q;
  logic [NumLinks-1:0][WaitRunW-1:0] wait_run_q;
  link_mask_t waited_long;
  link_mask_t wait_rule_links;
  adm_events_t events_q;

  // Slot reserve, ceil(80 / L) + 1 by range of L
  always_comb begin
    if (st_adm_set.slice_ticks >= slice_ticks_t'(TicksForOne)) begin
      reserve = slot_count_t'(2);
    end else if (st_adm_set.slice_ticks >= slice_ticks_t'(TicksForTwo)) begin
      reserve = slot_count_t'(3);
    end else if (st_adm_set.slice_ticks >= slice_ticks_t'(TicksForThree)) begin
      reserve = slot_count_t'(4);
    end else if (st_adm_set.slice_ticks >= slice_ticks_t'(TicksForFour)) begin
      reserve = slot_count_t'(5);
    end else begin
      reserve = slot_count_t'(6);
    end
  end

  // Find the receivers near full
  for (genvar link = 0; link < NumLinks; link++) begin : g_full
    assign rx_full[link] = rx_adm_level[link] > RxLevelW'(FullWaitLevel);
  end

  // Compare occupancy, slots and waiting receivers with the thresholds. A held link is left out,
  // and so is every link while a HOLD set is armed, because a held front end stops hits before
  // the buffer fills and its receiver may be full of idles that are safe to lose.
  // A full receiver of a dead link also keeps overload set, or overload would be entered again
  // in every other cycle.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      active_s1 <= 1'b0;
      high_reached_s1 <= 1'b0;
      below_low_s1 <= 1'b0;
      slots_low_s1 <= 1'b0;
      drop_ahead_s1 <= 1'b0;
      full_wait_s1 <= 1'b0;
    end else begin
      active_s1 <= st_adm_active;
      high_reached_s1 <= bm_adm_used >= st_adm_set.high;
      below_low_s1 <= bm_adm_used < st_adm_set.low;
      slots_low_s1 <= st_adm_free_slots <= reserve;
      drop_ahead_s1 <= st_adm_drop_ahead;
      full_wait_s1 <= (st_adm_set.policy == POLICY_TRUNCATE) &&
          ((rtr_adm_waiting & ~rtr_adm_armed_hold & ~hold_q & rx_full) != '0);
    end
  end

  // Count the cycles since a live link last waited, up to the settle time
  assign waiting_live = rtr_adm_waiting & ~wm_adm_dead;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      unwaited_s1 <= '0;
    end else if (waiting_live != '0) begin
      unwaited_s1 <= '0;
    end else if (!wait_settled) begin
      unwaited_s1 <= unwaited_s1 + 1'b1;
    end
  end

  assign wait_settled = (unwaited_s1 == WaitCountW'(WaitSettleCycles));

  // Set and clear overload with hysteresis
  always_comb begin
    if (!active_s1) begin
      overload_d = 1'b0;
    end else if (overload_q) begin
      overload_d = !(below_low_s1 && !slots_low_s1 && wait_settled && !drop_ahead_s1 &&
          !full_wait_s1);
    end else begin
      overload_d = high_reached_s1 || slots_low_s1 || full_wait_s1;
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      overload_q <= 1'b0;
    end else begin
      overload_q <= overload_d;
    end
  end

  // Keep a link held while its receiver is too full to take a burst at the PHY's peak rate.
  // After a long stall the receiver can hold 128 idles that the router takes at one per 12
  // cycles, and a frame sent as hold falls would overflow it.
  for (genvar link = 0; link < NumLinks; link++) begin : g_crowded
    assign rx_crowded[link] = rx_adm_level[link] > RxLevelW'(ResumeLevel);
  end

  // Register the crowded live links for the router while the policy is HOLD
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      crowded_q <= '0;
    end else if (st_adm_active && (st_adm_set.policy == POLICY_HOLD)) begin
      crowded_q <= rx_crowded & ~wm_adm_dead;
    end else begin
      crowded_q <= '0;
    end
  end

  // Count each link's cycles of waiting in a row, up to the hold limit. Dead links count too,
  // because a dead link that resumes far ahead of a window that cannot move is readmitted only at
  // the next close, and its receiver would fill with hits before then.
  for (genvar link = 0; link < NumLinks; link++) begin : g_wait_run
    always_ff @(posedge clk or negedge local_rst_n) begin
      if (!local_rst_n) begin
        wait_run_q[link] <= '0;
      end else if (!rtr_adm_waiting[link]) begin
        wait_run_q[link] <= '0;
      end else if (!waited_long[link]) begin
        wait_run_q[link] <= wait_run_q[link] + 1'b1;
      end
    end

    assign waited_long[link] = rtr_adm_waiting[link] &&
        (wait_run_q[link] == WaitRunW'(WaitHoldCycles - 1));
  end

  // Apply the wait rule under the newest open slice's HOLD, and to every link while a HOLD set is
  // armed. A commit to HOLD armed far ahead of a TRUNCATE window would otherwise leave the links
  // that run ahead unheld until its target opens, and their receivers would fill.
  assign wait_rule_links = (st_adm_set.policy == POLICY_HOLD) ? '1 : rtr_adm_armed_hold;

  // Hold every link while a closed slice can drain, else only links past the oldest open slice,
  // so that slice can still close. A link with items waiting beyond the window has passed it
  // too, although the watermark has not seen those items yet.
  //
  // Links outside every mask are held as well, because a commit can add them back. A link that
  // ran unheld through a long stall would be far ahead of a window that cannot move, and its
  // receiver would fill before its front end reacts.
  always_comb begin
    hold_d = '0;
    if (st_adm_active && overload_q && (st_adm_set.policy == POLICY_HOLD)) begin
      hold_d = st_adm_drainable ? '1 : (wm_adm_passed | waiting_live);
    end

    // Hold a link that has waited too long, or waits with a crowded receiver, overload or not
    if (st_adm_active) begin
      hold_d = hold_d | ((waited_long | (rtr_adm_waiting & rx_crowded)) & wait_rule_links);
    end

    if (st_adm_active) begin
      hold_d = hold_d | (hold_q & rx_crowded);
    end
  end

  // Count the cycles in which no closed slice could drain. Only page overload forces a close,
  // because closing an open slice frees neither a slot nor a waiting head.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      undrained_q <= '0;
    end else begin
      undrained_q <= {undrained_q[DrainSettleCycles-3:0], !st_adm_drainable};
    end
  end

  // Assert hold on every link while the core is in reset
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      hold_q  <= '1;
      force_q <= 1'b0;
    end else begin
      hold_q  <= hold_d;
      force_q <= st_adm_active && overload_q && !below_low_s1 && !st_adm_drainable &&
          (&undrained_q);
    end
  end

  // Register events. Hold is raised in reset, so the first cycle after it counts as held.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      events_q <= '{hold_active: 1'b1, default: 1'b0};
    end else begin
      events_q.overload_entered <= overload_d && !overload_q;
      events_q.hold_active <= |hold_d;
      events_q.slice_truncated <= st_adm_truncated;
      events_q.forced_close <= st_adm_forced;
    end
  end

  assign adm_st_overload = overload_q;
  assign adm_st_force = force_q;
  assign fe_hold = hold_q;
  assign adm_rtr_crowded = crowded_q;
  assign adm_cfg_overload = overload_q;
  assign adm_cfg_hold = hold_q;
  assign adm_mon_events = events_q;

endmodule
