// Admission control checker

module bw_admission_sva
  import bw_pkg::*;
#(
    localparam int unsigned RxLevelW = $clog2(RxFifoDepth + 1)
) (
    input logic clk,
    input logic rst_n,
    input page_count_t bm_adm_used,
    input logic st_adm_active,
    input cfg_set_t st_adm_set,
    input logic st_adm_drainable,
    input logic st_adm_drop_ahead,
    input link_mask_t rtr_adm_waiting,
    input link_mask_t rtr_adm_armed_hold,
    input link_mask_t wm_adm_dead,
    input link_mask_t wm_adm_passed,
    input logic [NumLinks-1:0][RxLevelW-1:0] rx_adm_level,
    input logic adm_st_overload,
    input logic adm_st_force,
    input link_mask_t fe_hold,
    input logic adm_cfg_overload,
    input link_mask_t adm_cfg_hold,
    input adm_events_t adm_mon_events
);

  localparam int unsigned QuietCycles = 16;
  localparam int unsigned DrainCycles = 8;
  localparam int unsigned ResumeLevel = 12;
  localparam int unsigned FullWaitLevel = 96;
  localparam int unsigned LongWaitCycles = 64;

  // Cycles without a waiting live link and without a drain, newest in bit 0
  logic [QuietCycles:0] quiet_history;
  logic [DrainCycles-1:0] undrained_history;
  link_mask_t rx_crowded;
  link_mask_t kept_links;
  link_mask_t waiting_live;
  int unsigned wait_run[NumLinks];
  link_mask_t long_waiters;
  link_mask_t rule_links;
  link_mask_t crowded_waiters;
  link_mask_t wait_held;
  logic full_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_history <= '0;
      undrained_history <= '0;
    end else begin
      quiet_history <= {quiet_history[QuietCycles-1:0], (rtr_adm_waiting & ~wm_adm_dead) == '0};
      undrained_history <= {undrained_history[DrainCycles-2:0], !st_adm_drainable};
    end
  end

  // Count each link's waiting cycles in a row, this one included. The wait rule takes dead links
  // too, while overload and its exemption take only live ones.
  assign waiting_live = rtr_adm_waiting & ~wm_adm_dead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_run <= '{default: 0};
    end else begin
      for (int link = 0; link < NumLinks; link++) begin
        wait_run[link] <= rtr_adm_waiting[link] ? wait_run[link] + 1 : 0;
      end
    end
  end

  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      long_waiters[link] = rtr_adm_waiting[link] && wait_run[link] + 1 >= LongWaitCycles;
    end
  end

  // The wait rule takes every link under the newest open slice's HOLD, and otherwise the links
  // whose head's slice may open with an armed HOLD set
  assign rule_links = (st_adm_set.policy == POLICY_HOLD) ? '1 : rtr_adm_armed_hold;
  assign wait_held = st_adm_active ?
      ((long_waiters | (rtr_adm_waiting & rx_crowded)) & rule_links) : '0;

  // Hold every link while the core is in reset. Start from the second edge in reset, because a
  // random start can find the reset already low with no edge to act on.
  a_hold_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> fe_hold == '1)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Status copies the unit's own outputs
  a_status_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_cfg_hold == fe_hold && adm_cfg_overload == adm_st_overload)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Hold and the forced close only follow an overload. The antecedents sample rst_n, because
  // disable iff sees the reset release one edge early.
  a_hold_needs_overload :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && !adm_st_overload |=> fe_hold == $past(kept_links | wait_held) && !adm_st_force)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Held links whose receiver holds more than 12 entries stay held during a run, whatever else
  // changes
  for (genvar link = 0; link < NumLinks; link++) begin : g_crowded
    assign rx_crowded[link] = rx_adm_level[link] > RxLevelW'(ResumeLevel);
  end

  assign kept_links = st_adm_active ? (fe_hold & rx_crowded) : '0;

  a_hold_kept_while_crowded :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |=> (fe_hold & $past(kept_links)) == $past(kept_links))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Hold every link whatever the masks while a closed slice can drain, and with nothing to drain
  // only the links that passed the oldest open slice, wait beyond the window or meet the wait rule
  a_hold_every_link :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_adm_active && adm_st_overload && st_adm_set.policy == POLICY_HOLD && st_adm_drainable
    |=> fe_hold == '1)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_hold_exempt :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_adm_active && adm_st_overload && st_adm_set.policy == POLICY_HOLD && !st_adm_drainable
    |=> fe_hold == $past(wm_adm_passed | waiting_live | kept_links | wait_held))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_truncate_holds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && st_adm_set.policy == POLICY_TRUNCATE |=> fe_hold == $past(kept_links | wait_held))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Under the wait rule a link that waited in each of the last 64 cycles is held, overload or
  // not, and dead or not
  for (genvar link = 0; link < NumLinks; link++) begin : g_long_wait
    a_hold_long_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
      rtr_adm_waiting[link] [* LongWaitCycles] ##0 (st_adm_active && rule_links[link])
      |=> fe_hold[link])
    else bw_sva_pkg::fail($sformatf("%m"));
  end

  // Under the wait rule a link that waits with more than 12 entries in its receiver is held at
  // once
  assign crowded_waiters = rtr_adm_waiting & rx_crowded & rule_links;

  a_hold_crowded_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_adm_active |=> (fe_hold & $past(crowded_waiters)) == $past(crowded_waiters))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Overload clears during a run only below LOW, after 16 cycles with no live link waiting and
  // with the next slice past every dropped hit, all as seen two cycles before
  a_clear_below_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && adm_st_overload ##1 !adm_st_overload && $past(st_adm_active, 2)
    |-> $past(bm_adm_used, 2) < $past(st_adm_set.low, 2))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_clear_after_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && adm_st_overload ##1 !adm_st_overload && $past(st_adm_active, 2)
    |-> (&quiet_history[QuietCycles:1]))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_clear_past_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && adm_st_overload ##1 !adm_st_overload && $past(st_adm_active, 2)
    |-> !$past(st_adm_drop_ahead, 2))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Under TRUNCATE a waiting link with more than 96 entries that is not held, while no HOLD set
  // is armed, sets overload and keeps it set, as seen two cycles before
  always_comb begin
    full_wait = 1'b0;
    for (int link = 0; link < NumLinks; link++) begin
      if (rtr_adm_waiting[link] && !rtr_adm_armed_hold[link] && !fe_hold[link] &&
          rx_adm_level[link] > RxLevelW'(FullWaitLevel)) begin
        full_wait = 1'b1;
      end
    end
  end

  a_full_wait_overload :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && st_adm_active && st_adm_set.policy == POLICY_TRUNCATE && full_wait |-> ##2
    adm_st_overload)
  else bw_sva_pkg::fail($sformatf("%m"));

  // A forced close needs page overload and eight cycles without a drain
  a_force_needs_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && adm_st_force |-> $past(bm_adm_used, 2) >= $past(st_adm_set.low, 2))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_force_needs_no_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && adm_st_force |-> (&undrained_history))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Events
  a_entered_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_mon_events.overload_entered == (adm_st_overload && !$past(adm_st_overload)))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_hold_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_mon_events.hold_active == (fe_hold != '0))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Outside a run nothing is overloaded after the pipeline has drained
  a_idle_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    !st_adm_active [* 2] |=> !adm_st_overload)
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_admission bw_admission_sva u_bw_admission_sva (
    .clk(clk),
    .rst_n(local_rst_n),
    .bm_adm_used(bm_adm_used),
    .st_adm_active(st_adm_active),
    .st_adm_set(st_adm_set),
    .st_adm_drainable(st_adm_drainable),
    .st_adm_drop_ahead(st_adm_drop_ahead),
    .rtr_adm_waiting(rtr_adm_waiting),
    .rtr_adm_armed_hold(rtr_adm_armed_hold),
    .wm_adm_dead(wm_adm_dead),
    .wm_adm_passed(wm_adm_passed),
    .rx_adm_level(rx_adm_level),
    .adm_st_overload(adm_st_overload),
    .adm_st_force(adm_st_force),
    .fe_hold(fe_hold),
    .adm_cfg_overload(adm_cfg_overload),
    .adm_cfg_hold(adm_cfg_hold),
    .adm_mon_events(adm_mon_events)
);
