// Link disabled and re-enabled two epochs later, and late hits across a length change

`timescale 1ps / 1ps

module tb_top_epochs;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  bw_env env;

  // Commit the staged set a few slices ahead and wait until it is in force
  task automatic commit_ahead(int unsigned ahead, int unsigned epoch);
    bit [31:0] newest;
    bit accepted;
    int unsigned reason;
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + ahead, accepted, reason);
    bw_report::check(accepted, $sformatf(
                     "commit for epoch %0d refused with reason %0d", epoch, reason));
    env.rc.wait_epoch(epoch);
  endtask

  initial begin
    tb_param_set_t  set;
    tb_link_stats_t stats;

    env = new("tb_top_epochs", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 600_000;
    env.start();

    // Start with 512-tick slices, window 2, and link 11 lagging 300 ticks
    set = tb_default_set();
    set.slice_ticks = 512;
    set.window = 2;
    env.set_traffic(24'hFF_FFFF, 20.0, 1.0, 20.0, 1.0);
    env.set_skew(20, 2);
    env.fe[11].latency = 300;
    env.start_run(set, 48'h0000_0A00_0000, 32'd900);
    env.wait_ticks(4 * 512);

    // Halve the slice length, so that link 11 sends late hits of the old epoch
    env.rc.stage_slice_ticks(256);
    commit_ahead(2, 1);
    env.wait_ticks(3 * 256);

    // Disable link 5 in the middle of a slice, then keep the mask for one more epoch
    env.rc.stage_link_mask(24'hFF_FFDF);
    commit_ahead(2, 2);
    env.wait_ticks(200);
    env.rc.stage_window(3);
    commit_ahead(2, 3);
    env.wait_ticks(2 * 256);

    // Re-enable link 5 two epochs after it was disabled, past the slot reserve
    env.rc.stage_link_mask(24'hFF_FFFF);
    commit_ahead(3, 4);
    env.wait_ticks(4 * 256);
    env.stop_and_check();

    // Check that each case really happened
    env.rc.read_link_stats(5, stats);
    bw_report::check(stats.masked > 0 && stats.placed > 0, "link 5 was not both masked and placed");
    env.rc.read_link_stats(11, stats);
    bw_report::check(stats.placed > 0, "link 11 placed nothing");
    $display("[%0d] link 11: %0d placed, %0d stale", env.clock.cycle, stats.placed, stats.stale);
    env.finish();
  end
endmodule
