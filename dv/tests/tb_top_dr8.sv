// Validation counts a dead link of the staged mask at the WINDOW_PAGES limit

`timescale 1ps / 1ps

module tb_top_dr8;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    bit [31:0] newest;
    bit [31:0] value;
    bit accepted;
    int unsigned reason;
    int unsigned limit;

    env = new("tb_top_dr8", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 300_000;
    env.start();

    // Link 9 is silent from the start and times out after 24,000 cycles
    set = tb_default_set();
    env.set_traffic(24'hFF_FDFF, 10.0, 1.0, 30.0, 1.0);
    env.set_skew(20, 1);
    env.rc.set_link_timeout(24_000);
    env.start_run(set, 48'h0000_0630_0000, 32'd0);
    env.wait_cycles(30_000);
    env.check_dead_links(24'h00_0200);

    // Put LOW exactly at the window's worst case with all 24 links of the mask.
    // Counting only the 23 live links would leave 136 pages of room and accept.
    limit = set.window * 24 * (set.slice_ticks / 16 + 1) + 16;
    env.rc.stage_thresholds(set.high, limit);
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + 4, accepted, reason);
    bw_report::check(!accepted && reason == 2, $sformatf(
                     "commit at LOW %0d: accepted %0d, reason %0d, expected WINDOW_PAGES", limit,
                     accepted, reason));
    env.rc.read(RegCommitStatus, value);
    bw_report::check(value[7:4] == 2 && value[31:16] == 0, $sformatf(
                     "COMMIT_STATUS %08h after the refusal", value));

    // One page above the limit is accepted
    env.rc.stage_thresholds(set.high, limit + 1);
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + 4, accepted, reason);
    bw_report::check(accepted, $sformatf("commit at LOW %0d refused with reason %0d", limit + 1,
                                         reason));
    env.rc.wait_epoch(1);
    env.check_dead_links(24'h00_0200);
    env.wait_ticks(2 * 256);
    env.stop_and_check();
    env.finish();
  end
endmodule
