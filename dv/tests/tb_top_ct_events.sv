// Early record meeting XOFF, a commit and a dying link

`timescale 1ps / 1ps

module tb_top_ct_events;
  import bw_tb_pkg::*;

  localparam int unsigned Slice = 12;
  localparam int unsigned LaggingLink = 22;
  localparam int unsigned LaggingLag = 3200;
  localparam int unsigned OtherLag = 1200;
  localparam int unsigned DyingLink = 5;
  localparam int unsigned XoffCycles = 1500;

  bw_tb_harness harness ();

  bw_env env;

  // Return the uplink whose record in progress is for the given slice, or -1
  function automatic int uplink_of(bit [31:0] id);
    foreach (env.serializer[u])
    if (env.serializer[u].current != null && env.serializer[u].current.items.size() >= 2 &&
        env.serializer[u].current.items[1] == id)
      return u;
    return -1;
  endfunction

  // Tell whether the record in progress on an uplink already holds a link's block
  function automatic bit block_sent(int uplink, int unsigned link);
    bw_record record;
    int position;
    record = env.serializer[uplink].current;
    if (record == null) return 0;
    position = TbHeaderItems;
    while (position < record.items.size()) begin
      bit [31:0] control;
      control = record.items[position];
      if (control[31:28] != 4'hC) return 0;
      if (control[20:16] == link && position + 1 + control[15:0] <= record.items.size()) return 1;
      position += 1 + control[15:0];
      if (position % 2 != 0) position++;
    end
    return 0;
  endfunction

  initial begin
    tb_param_set_t set;
    tb_param_set_t next;
    tb_time_t start_time;
    tb_time_t slice_end;
    bit [31:0] newest;
    bit accepted;
    int unsigned reason;
    int uplink;
    int unsigned waited;
    longint unsigned record_seen_cycle;
    longint unsigned xoff_from;
    bw_run_info run;

    env = new("tb_top_ct_events", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 2_000_000;
    env.start();

    // Full-rate links 1,200 ticks behind, so the depth close of the slice comes
    // about 1,900 ticks after the dying link falls silent, later than its timeout
    // of 1,768 ticks. One link lags beyond the window but keeps sending, so it
    // stays live by the silence limit and never passes the slice's end before
    // that close. The dying link runs ahead, so its block is among the first to
    // leave.
    set = tb_default_set();
    env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
    env.set_skew(0, 4);
    foreach (env.fe[l]) begin
      env.fe[l].full_rate = 1;
      env.fe[l].burst_words = 40;
      env.fe[l].latency = OtherLag;
    end
    env.fe[LaggingLink].latency = LaggingLag;
    env.fe[DyingLink].latency = 0;
    env.rc.set_link_timeout(26_524);
    start_time = 48'h0000_2000_0000;
    slice_end = start_time + tb_time_t'(Slice + 1) * set.slice_ticks;
    env.start_run(set, start_time, 32'd0);

    // Find the slice's record while the model still holds the slice open.
    // Every slice waits for the lagging link and closes by depth, and a record
    // starts only once an uplink is freed by an earlier close, so allow up to
    // ten periods past the slice's start.
    waited = 0;
    do begin
      env.wait_cycles(1);
      uplink = uplink_of(Slice);
      waited++;
    end while (uplink < 0 && waited < (Slice + 10) * set.slice_ticks * 15);
    record_seen_cycle = env.clock.cycle;
    bw_report::check(uplink >= 0, $sformatf("slice %0d never started a record", Slice));
    if (uplink < 0) env.finish();
    run = env.model.run;
    $display("[%0d] tb_top_ct_events: slice %0d started on uplink %0d at tick %0h, its end at %0h",
             env.clock.cycle, Slice, uplink, env.clock.now, slice_end);
    bw_report::check(!run.close_cycle.exists(Slice), $sformatf(
                     "slice %0d was closed when its record started", Slice));

    // Commit a new uplink count for the next slice to open, right after the early start
    env.rc.read(RegNewestSlice, newest);
    next = set;
    next.uplinks = 2;
    env.rc.stage_set(next);
    env.rc.commit_at_slice(newest + 1, accepted, reason);
    if (!accepted && reason == 6) env.rc.commit_at_slice(newest + 2, accepted, reason);
    bw_report::check(accepted, $sformatf("commit after the early start refused with reason %0d",
                                         reason));

    // Silence a link as soon as its block for the slice has left
    waited = 0;
    while (!block_sent(uplink, DyingLink) && env.serializer[uplink].current != null &&
           waited < 200 * 15) begin
      env.wait_cycles(1);
      waited++;
    end
    bw_report::check(block_sent(uplink, DyingLink), $sformatf(
                     "link %0d's block never left before the record ended", DyingLink));
    env.fe[DyingLink].silence(env.clock.now);
    $display("[%0d] tb_top_ct_events: link %0d silent at tick %0h after its block left",
             env.clock.cycle, DyingLink, env.clock.now);

    // Hold the record's uplink in XOFF while the other blocks leave
    xoff_from = env.clock.cycle;
    env.serializer[uplink].force_xoff = 1;
    env.wait_cycles(XoffCycles);
    env.serializer[uplink].force_xoff = 0;
    $display("[%0d] tb_top_ct_events: uplink %0d in XOFF from cycle %0d", env.clock.cycle, uplink,
             xoff_from);

    // Let the dying link time out and the slices behind it close, then stop
    env.wait_ticks(2600);
    env.stop_and_check();

    // Check that the cases met as planned
    run = env.model.run;
    bw_report::check(run.record_early.exists(Slice) && run.record_early[Slice], $sformatf(
                     "slice %0d was not dispatched early", Slice));
    bw_report::check(run.record_uplink.exists(Slice) && run.record_uplink[Slice] == uplink,
                     $sformatf("slice %0d did not finish on uplink %0d", Slice, uplink));
    bw_report::check(run.record_first.exists(Slice) && run.record_first[Slice] <= xoff_from &&
                     run.record_last[Slice] > xoff_from + XoffCycles, $sformatf(
                     "slice %0d's record did not span the XOFF", Slice));
    bw_report::check(run.record_reason.exists(Slice) && run.record_reason[Slice] == CLOSE_DEPTH,
                     $sformatf("slice %0d did not close by window depth", Slice));
    bw_report::check(run.dead_at_close[Slice][DyingLink] && !run.dead_at_close[Slice][LaggingLink],
                     $sformatf("slice %0d: dead at close %06h, expected link %0d alone", Slice,
                               run.dead_at_close[Slice], DyingLink));
    bw_report::check(run.record_dead.exists(Slice) && run.record_dead[Slice][DyingLink],
                     $sformatf("slice %0d: T5 does not list link %0d", Slice, DyingLink));
    bw_report::check(env.model.epoch_of(int'(newest) + 2) == 1, "the commit did not apply");
    $display("[%0d] tb_top_ct_events: %0d early records, slice %0d closed by %s in cycle %0d",
             env.clock.cycle, env.scoreboard.early_records, Slice,
             run.record_reason[Slice].name(), run.close_cycle[Slice]);
    $display("[%0d] tb_top_ct_events: slice %0d has T5 %06h", env.clock.cycle, Slice,
             run.record_dead[Slice]);
    env.finish();
  end
endmodule
