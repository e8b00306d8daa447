// Lock loss with a front end that resends from 1,000 ticks back

`timescale 1ps / 1ps

module tb_top_replay;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  localparam int unsigned ReplayLink = 5;
  localparam int unsigned SlowLink = 17;
  localparam int unsigned ReplayTicks = 1000;

  initial begin
    bw_env env;
    bw_run_info run;
    tb_param_set_t set;
    tb_time_t start_time;
    tb_link_stats_t stats;
    int unsigned stale_before;
    int unsigned others_stale;

    env = new("tb_top_replay", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 1_500_000;
    env.start();

    // Keep one link 1,500 ticks behind, so the slices the replay reaches stay open
    set = tb_default_set();
    set.slice_ticks = 256;
    set.window = 8;
    env.set_traffic(24'hFF_FFFF, 20.0, 1.0, 20.0, 1.0);
    env.set_skew(200, 2);
    env.fe[ReplayLink].latency = 0;
    env.fe[SlowLink].latency = 1500;
    start_time = 48'h0000_0001_0000;
    env.start_run(set, start_time, 32'd500);
    run = env.model.run;

    // Make the replayed link lose lock and send again from 1,000 ticks back
    env.wait_ticks(6 * 256 + 100);
    stale_before = run.behind_newest[ReplayLink];
    $display("[%0d] link %0d: newest slice placed %0d, %0d hits seen", env.clock.cycle,
             ReplayLink, run.first_id + run.placed_newest[ReplayLink], env.model.hits.size());
    $display("[%0d] link %0d loses lock and resends from %0d ticks back", env.clock.cycle,
             ReplayLink, ReplayTicks);
    env.fe[ReplayLink].rewind(ReplayTicks);
    env.wait_ticks(8 * 256);
    $display("[%0d] %0d hits of link %0d lie behind its newest slice", env.clock.cycle,
             run.behind_newest[ReplayLink] - stale_before, ReplayLink);
    bw_report::check(
        run.behind_newest[ReplayLink] - stale_before >= 100, $sformatf(
        "only %0d hits resent behind the newest slice", run.behind_newest[ReplayLink] - stale_before
        ));
    foreach (run.behind_newest[l]) if (l != ReplayLink) others_stale += run.behind_newest[l];
    bw_report::check(others_stale == 0, $sformatf(
                     "%0d hits of other links behind their newest slice", others_stale));

    // Every counter, every record and the pages after the drain
    env.wait_ticks(4 * 256);
    env.stop_and_check();
    env.check_pages_idle();
    env.rc.read_link_stats(ReplayLink, stats);
    $display("[%0d] link %0d: placed %0d stale %0d lock losses %0d", env.clock.cycle, ReplayLink,
             stats.placed, stats.stale, stats.lock_losses);
    bw_report::check(stats.lock_losses == 1, $sformatf(
                     "link %0d lock losses %0d, expected 1", ReplayLink, stats.lock_losses));
    bw_report::check(stats.stale >= run.behind_newest[ReplayLink], $sformatf(
                     "link %0d SNAP_STALE %0d, below the %0d resent hits",
                     ReplayLink,
                     stats.stale,
                     run.behind_newest[ReplayLink]
                     ));
    env.finish();
  end
endmodule
