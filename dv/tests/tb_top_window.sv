// Stale, masked and pre-run hits around window-depth closes

`timescale 1ps / 1ps

module tb_top_window;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    tb_time_t start_time;
    tb_link_stats_t stats;

    env = new("tb_top_window", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 300_000;
    env.start();

    // Window of four 64-tick slices, link 9 left out of the mask
    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 4;
    set.link_mask = 24'hFF_FDFF;
    env.set_traffic(24'h00_03FF, 20.0, 1.0, 20.0, 1.0);
    env.set_skew(10, 2);

    // Link 6 lags far behind the window, link 7 straddles its closes
    env.fe[6].latency = 600;
    env.fe[7].latency = 190;
    env.fe[8].latency = 150;
    start_time = 48'h0000_0002_0000;
    env.start_run(set, start_time, 32'd1);

    // Link 8 sends hits from before the run start
    env.fe[8].hits_from = start_time - 400;
    env.wait_ticks(24 * 64);
    env.stop_and_check();

    // Make sure each outcome was really exercised
    env.rc.read_link_stats(6, stats);
    bw_report::check(stats.stale > 50 && stats.placed == 0, "link 6 hits were not all stale");
    env.rc.read_link_stats(7, stats);
    bw_report::check(stats.stale > 0, "link 7 had no stale hit");
    env.rc.read_link_stats(8, stats);
    bw_report::check(stats.prerun > 0, "link 8 had no pre-run hit");
    env.rc.read_link_stats(9, stats);
    bw_report::check(stats.masked > 50 && stats.placed == 0, "link 9 hits were not masked");
    env.finish();
  end
endmodule
