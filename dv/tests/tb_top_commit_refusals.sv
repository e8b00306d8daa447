// Commits refused during a run for range, thresholds, headroom and slots

`timescale 1ps / 1ps

module tb_top_commit_refusals;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  bw_env env;

  // Commit a set during the run and expect its refusal code
  task automatic expect_refusal(string label, tb_param_set_t set, int unsigned expected);
    bit accepted;
    int unsigned reason;
    bit [31:0] newest;
    bit [31:0] epoch_before;
    bit [31:0] epoch_after;
    env.rc.read(RegCommitStatus, epoch_before);
    env.rc.read(RegNewestSlice, newest);
    env.rc.stage_set(set);
    env.rc.commit_at_slice(newest + 20, accepted, reason);
    bw_report::check(!accepted && reason == expected, $sformatf(
                     "COMMIT with %s: accepted %0d reason %0d, expected refusal %0d",
                     label,
                     accepted,
                     reason,
                     expected
                     ));
    env.rc.read(RegCommitStatus, epoch_after);
    bw_report::check(epoch_after[31:16] == epoch_before[31:16], $sformatf(
                     "COMMIT with %s: accepted epoch moved from %0d to %0d",
                     label,
                     epoch_before[31:16],
                     epoch_after[31:16]
                     ));
  endtask

  initial begin
    tb_param_set_t good;
    tb_param_set_t set;

    env = new("tb_top_commit_refusals", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 600_000;
    env.start();

    // Stream on every link
    good = tb_default_set();
    good.slice_ticks = 128;
    good.window = 4;
    env.set_traffic(24'hFF_FFFF, 30.0, 1.0, 30.0, 1.0);
    env.set_skew(100, 4);
    env.start_run(good, 48'h0000_0000_6000, 32'd300);
    env.wait_ticks(4 * 128);

    // Code 1, a window of 17 slices
    set = good;
    set.window = 17;
    expect_refusal("window 17", set, 1);

    // Code 3, LOW above HIGH with the window below LOW
    set = good;
    set.high = 4500;
    set.low = 5000;
    expect_refusal("LOW above HIGH", set, 3);

    // Code 4, HIGH 8000 leaves less than 24 x (14 + 1) + 16 pages of headroom
    set = good;
    set.high = 8000;
    expect_refusal("HIGH 8000", set, 4);

    // Code 5, one link of 16-tick triggered slices held for 2,000 ticks of latency
    set = good;
    set.slice_ticks = 16;
    set.window = 16;
    set.link_mask = 24'h00_0001;
    set.mode = 1'b1;
    expect_refusal("16-tick triggered slices", set, 5);

    // The run goes on with the first set
    env.rc.stage_set(good);
    env.wait_ticks(4 * 128);
    env.stop_and_check();
    env.finish();
  end
endmodule
