// Validation refusals over APB, one case for every reason code

`timescale 1ps / 1ps

module tb_top_refusals;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  bw_env env;

  // Start a run with the given set and expect the given outcome
  task automatic expect_start(string label, tb_param_set_t set, int unsigned expected);
    bit accepted;
    int unsigned reason;
    bit [31:0] value;
    env.rc.write(RegIrqStatus, 32'h3);
    env.rc.stage_set(set);
    env.rc.run_start(48'h0000_0000_4000, 32'd0, accepted, reason);
    bw_report::check(!accepted && reason == expected, $sformatf(
                     "START with %s: accepted %0d reason %0d, expected refusal %0d",
                     label,
                     accepted,
                     reason,
                     expected
                     ));
    env.rc.read(RegIrqStatus, value);
    bw_report::check(value[1:0] == 2'b10, $sformatf("START with %s: IRQ_STATUS %08h", label, value
                     ));
    env.rc.read(RegStatus, value);
    bw_report::check(value[0] == 0, $sformatf("START with %s started a run", label));
  endtask

  task automatic expect_read(bit [11:0] addr, bit [31:0] expected, string label);
    bit [31:0] value;
    env.rc.read(addr, value);
    bw_report::check(value == expected, $sformatf(
                     "%s reads %08h, expected %08h", label, value, expected));
  endtask

  // Commit the given set and expect the given outcome
  task automatic expect_commit(string label, tb_param_set_t set, bit [31:0] target,
                               int unsigned expected);
    bit accepted;
    int unsigned reason;
    bit [31:0] value;
    env.rc.write(RegIrqStatus, 32'h3);
    env.rc.stage_set(set);
    env.rc.commit_at_slice(target, accepted, reason);
    if (expected == 0)
      bw_report::check(accepted, $sformatf("COMMIT with %s: refused with reason %0d", label, reason
                       ));
    else
      bw_report::check(!accepted && reason == expected, $sformatf(
                       "COMMIT with %s: accepted %0d reason %0d, expected refusal %0d",
                       label,
                       accepted,
                       reason,
                       expected
                       ));
    env.rc.read(RegIrqStatus, value);
    bw_report::check(value[1:0] == (expected == 0 ? 2'b01 : 2'b10), $sformatf(
                     "COMMIT with %s: IRQ_STATUS %08h", label, value));
  endtask

  initial begin
    tb_param_set_t good;
    tb_param_set_t set;
    bit [31:0] newest;
    bit [31:0] value;

    env = new("tb_top_refusals", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 400_000;
    env.start();
    good = tb_default_set();
    good.slice_ticks = 64;
    good.window = 4;

    // RANGE, field by field
    set = good;
    set.slice_ticks = 15;
    expect_start("15-tick slices", set, 1);
    set = good;
    set.slice_ticks = 4097;
    expect_start("4097-tick slices", set, 1);
    set = good;
    set.window = 0;
    expect_start("window 0", set, 1);
    set = good;
    set.window = 17;
    expect_start("window 17", set, 1);
    set = good;
    set.link_mask = 0;
    expect_start("an empty mask", set, 1);
    set = good;
    set.uplinks = 3;
    expect_start("three uplinks", set, 1);
    set = good;
    set.high = 8193;
    expect_start("HIGH 8193", set, 1);
    set = good;
    set.low = 0;
    expect_start("LOW 0", set, 1);

    // WINDOW_PAGES: 16 x 24 x 257 + 16 pages
    set = good;
    set.slice_ticks = 4096;
    set.window = 16;
    expect_start("a 16-deep window of 4096 ticks", set, 2);

    // LOW_HIGH
    set = good;
    set.link_mask = 24'h00_0001;
    set.slice_ticks = 16;
    set.window = 1;
    set.low = 5000;
    set.high = 4000;
    expect_start("LOW above HIGH", set, 3);

    // HEADROOM: 8192 + 24 x 15 + 16
    set = good;
    set.slice_ticks = 256;
    set.high = 8192;
    expect_start("HIGH 8192", set, 4);

    // SLOTS: 1 + 4 + 2000 / 16 + 2 slots in triggered mode
    set = good;
    set.link_mask = 24'h00_0001;
    set.slice_ticks = 16;
    set.window = 1;
    set.mode = 1;
    expect_start("2000 ticks of trigger latency", set, 5);

    // NOT_RUNNING
    expect_commit("no run", good, 32'd10, 8);

    // Check that STOP with no run does nothing
    env.rc.write(RegIrqStatus, 32'h1FF);
    env.rc.write(RegControl, 32'h2);
    env.wait_cycles(200);
    env.rc.read(RegStatus, value);
    bw_report::check(value[1:0] == 0, $sformatf("STATUS %08h after STOP with no run", value));
    env.rc.read(RegIrqStatus, value);
    bw_report::check(value == 0, $sformatf("IRQ_STATUS %08h after STOP with no run", value));

    // Start a good run with START and STOP in one write, so that STOP is ignored
    env.set_traffic(24'h00_00F0, 10.0, 1.0, 20.0, 1.0);
    env.rc.stage_set(good);
    begin
      bit accepted;
      int unsigned reason;
      env.rc.run_start(48'h0000_0000_4000, 32'd0, accepted, reason, 32'h3);
      bw_report::check(accepted, $sformatf("START with STOP refused with reason %0d", reason));
    end
    env.start_links(48'h0000_0000_4000);
    env.rc.read(RegIrqStatus, value);
    bw_report::check(value[0], "accepted START did not raise cause 0");
    env.wait_ticks(2 * 64);
    env.rc.read(RegStatus, value);
    bw_report::check(value[0] && value[12:8] == 4, $sformatf(
                     "STATUS %08h, expected running with four open slices", value));

    // Check that a second START while running is ignored
    env.rc.read(RegCommitStatus, value);
    env.rc.write(RegStartTimeLo, 32'h0000_9000);
    env.rc.write(RegControl, 32'h1);
    env.wait_cycles(200);
    begin
      bit [31:0] after;
      env.rc.read(RegCommitStatus, after);
      bw_report::check(after == value, $sformatf(
                       "START while running changed COMMIT_STATUS to %08h", after));
    end
    env.rc.read(RegStatus, value);
    bw_report::check(value[0], "START while running stopped the run");
    env.wait_ticks(6 * 64);
    env.rc.read(RegNewestSlice, newest);
    $display("[%0d] newest slice %0d", env.clock.cycle, newest);

    // WINDOW_PAGES counts the 20 silent links too: 8 x 24 x 17 + 16 is not below 3280
    set = good;
    set.slice_ticks = 256;
    set.window = 8;
    set.low = 3280;
    expect_commit("silent links at the page limit", set, newest + 40, 2);

    // TARGET_OPENED
    expect_commit("an open target", good, newest, 6);

    // RETAINED_PAGES: 24 x 257 + 24 x 257 x 2 + 16 pages in triggered mode
    env.rc.write(RegTriggerLatency, 32'd100);
    set = good;
    set.slice_ticks = 4096;
    set.window = 1;
    set.uplinks = 2;
    set.mode = 1;
    set.low = 6200;
    set.high = 7000;
    expect_commit("triggered 4096-tick slices", set, newest + 40, 9);

    // ARMED: arm two uplinks a few slices ahead, then commit again
    env.rc.read(RegNewestSlice, newest);
    set = good;
    set.uplinks = 2;
    expect_commit("two uplinks", set, newest + 8, 0);
    env.rc.read(RegStatus, value);
    bw_report::check(value[3], "STATUS does not show the armed commit");
    expect_commit("a second commit", good, newest + 12, 7);

    // Let the armed set apply and check it in the records
    env.rc.wait_epoch(1);
    env.rc.read(RegStatus, value);
    bw_report::check(!value[3], "STATUS still shows a commit armed");
    env.wait_ticks(6 * 64);

    // Send two COMMIT writes back to back, then change a staged register at once
    begin
      tb_param_set_t snapshot;
      bit first_error;
      bit second_error;
      bit accepted;
      int unsigned reason;
      int unsigned epoch;
      env.rc.stage_uplinks(4);
      snapshot = env.rc.staged;
      env.rc.write(RegIrqStatus, 32'h3);
      env.rc.read(RegNewestSlice, newest);
      env.rc.access(1'b1, RegCommit, newest + 8, 4'hF, value, first_error);
      env.rc.access(1'b1, RegCommit, newest + 9, 4'hF, value, second_error);
      env.rc.stage_uplinks(2);
      env.rc.wait_commit_done(accepted, reason, epoch);
      env.rc.read(RegIrqStatus, value);
      $display("[%0d] back-to-back commits: second %s, last outcome reason %0d", env.clock.cycle,
               second_error ? "got PSLVERR" : "was validated", reason);
      bw_report::check(!first_error && value[0], $sformatf(
                       "first of two commits not accepted: IRQ_STATUS %08h", value));
      if (second_error)
        bw_report::check(accepted && value[1] == 0, "a COMMIT that got PSLVERR had an effect");
      else
        bw_report::check(
            !accepted && reason == 7 && value[1], $sformatf(
            "second commit: accepted %0d reason %0d, expected refusal 7", accepted, reason));
      env.model.commit_accepted(newest + 8, snapshot);
      env.rc.wait_epoch(2);
      expect_read(RegStageUplinks, 32'd2, "STAGE_UPLINKS after the commit");
    end
    env.wait_ticks(6 * 64);

    // TARGET_NEAR: take link 0 out, then add it back at the slot reserve of 64-tick slices,
    // ceil(80 / 64) + 1 = 3 slices after the newest, and one slice beyond it
    set = good;
    set.link_mask = 24'hFF_FFFE;
    env.rc.read(RegNewestSlice, newest);
    expect_commit("link 0 left out", set, newest + 8, 0);
    env.rc.wait_epoch(3);
    set.link_mask = 24'hFF_FFFF;
    env.rc.read(RegNewestSlice, newest);
    expect_commit("link 0 added 3 slices ahead", set, newest + 3, ReasonTargetNear);
    begin
      bit accepted;
      int unsigned reason;
      bit [31:0] after;

      // Try again if a slice opened during the commit, which makes it near
      for (int attempt = 0; attempt < 4 && !accepted; attempt++) begin
        env.rc.read(RegNewestSlice, newest);
        env.rc.commit_at_slice(newest + 4, accepted, reason);
        env.rc.read(RegNewestSlice, after);
        if (!accepted)
          bw_report::check(reason == ReasonTargetNear && after != newest, $sformatf(
                           "link 0 added 4 slices ahead: refused with reason %0d, newest %0d to %0d",
                           reason,
                           newest,
                           after
                           ));
      end
      bw_report::check(accepted, "link 0 added 4 slices ahead was never accepted");
    end
    env.rc.wait_epoch(4);
    env.wait_ticks(6 * 64);
    env.rc.staged = good;
    env.stop_and_check();
    env.finish();
  end
endmodule
