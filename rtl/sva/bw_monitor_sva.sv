// Monitor checker

module bw_monitor_sva
  import bw_pkg::*;
  import bw_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [IrqW-1:0] irq_set,
    input logic [IrqW-1:0] irq_status_q,
    input adm_events_t adm_events_s1,
    input trig_events_t trig_events_s1,
    input logic [31:0] overload_entries_q,
    input logic [31:0] hold_cycles_q,
    input logic [31:0] slices_truncated_q,
    input logic [31:0] forced_closes_q,
    input logic [31:0] trig_accepted_q,
    input logic [31:0] trig_late_q,
    input logic [31:0] trig_overflowed_q,
    input logic [31:0] trig_ignored_q
);

  // Keep a raised cause set whatever the clear
  a_cause_sticks :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ##1 (($past(irq_set) & ~irq_status_q) == '0))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Count each event exactly once
  a_overload_count :
  assert property (@(posedge clk) disable iff (!rst_n) ##1
                   overload_entries_q == $past(overload_entries_q) +
                       32'($past(adm_events_s1.overload_entered)))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_hold_count :
  assert property (@(posedge clk) disable iff (!rst_n) ##1
                   hold_cycles_q == $past(hold_cycles_q) + 32'($past(adm_events_s1.hold_active)))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_truncated_count :
  assert property (@(posedge clk) disable iff (!rst_n) ##1
                   slices_truncated_q == $past(slices_truncated_q) +
                       32'($past(adm_events_s1.slice_truncated)))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_forced_count :
  assert property (@(posedge clk) disable iff (!rst_n) ##1
                   forced_closes_q == $past(forced_closes_q) +
                       32'($past(adm_events_s1.forced_close)))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_trigger_counts :
  assert property (@(posedge clk) disable iff (!rst_n) ##1
                   trig_accepted_q == $past(trig_accepted_q) +
                       32'($past(trig_events_s1.accepted)) &&
                   trig_late_q == $past(trig_late_q) + 32'($past(trig_events_s1.late)) &&
                   trig_overflowed_q == $past(trig_overflowed_q) +
                       32'($past(trig_events_s1.overflowed)) &&
                   trig_ignored_q == $past(trig_ignored_q) + 32'($past(trig_events_s1.ignored)))
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_monitor_stats bw_monitor_sva u_bw_monitor_sva (
    .clk(clk),
    .rst_n(rst_n),
    .irq_set(irq_set),
    .irq_status_q(irq_status_q),
    .adm_events_s1(adm_events_s1),
    .trig_events_s1(trig_events_s1),
    .overload_entries_q(event_counts_q[CountOverloadEntries]),
    .hold_cycles_q(event_counts_q[CountHoldCycles]),
    .slices_truncated_q(event_counts_q[CountSlicesTruncated]),
    .forced_closes_q(event_counts_q[CountForcedCloses]),
    .trig_accepted_q(event_counts_q[CountTrigAccepted]),
    .trig_late_q(event_counts_q[CountTrigLate]),
    .trig_overflowed_q(event_counts_q[CountTrigOverflowed]),
    .trig_ignored_q(event_counts_q[CountTrigIgnored])
);
