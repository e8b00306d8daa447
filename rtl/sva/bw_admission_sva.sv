// Admission control checker

module bw_admission_sva
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic st_adm_active,
    input cfg_set_t st_adm_set,
    input logic st_adm_drainable,
    input link_mask_t wm_adm_passed,
    input logic adm_st_overload,
    input logic adm_st_force,
    input link_mask_t fe_hold,
    input logic adm_cfg_overload,
    input link_mask_t adm_cfg_hold,
    input adm_events_t adm_mon_events
);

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
    rst_n && !adm_st_overload |=> fe_hold == '0 && !adm_st_force)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Hold only enabled links, and exempt links inside the oldest slice only with nothing to drain
  a_hold_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |=> (fe_hold & ~$past(st_adm_set.link_mask)) == '0)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_hold_every_link :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_adm_active && adm_st_overload && st_adm_set.policy == POLICY_HOLD && st_adm_drainable
    |=> fe_hold == $past(st_adm_set.link_mask))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_hold_exempt :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_adm_active && adm_st_overload && st_adm_set.policy == POLICY_HOLD && !st_adm_drainable
    |=> fe_hold == $past(st_adm_set.link_mask & wm_adm_passed))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_truncate_holds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && st_adm_set.policy == POLICY_TRUNCATE |=> fe_hold == '0)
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
    .rst_n(rst_n),
    .st_adm_active(st_adm_active),
    .st_adm_set(st_adm_set),
    .st_adm_drainable(st_adm_drainable),
    .wm_adm_passed(wm_adm_passed),
    .adm_st_overload(adm_st_overload),
    .adm_st_force(adm_st_force),
    .fe_hold(fe_hold),
    .adm_cfg_overload(adm_cfg_overload),
    .adm_cfg_hold(adm_cfg_hold),
    .adm_mon_events(adm_mon_events)
);
