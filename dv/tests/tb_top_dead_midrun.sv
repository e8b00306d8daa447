// A link that dies in mid-run and comes back

`timescale 1ps / 1ps

module tb_top_dead_midrun;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    tb_link_stats_t stats;
    bit [31:0] value;
    tb_time_t silent_from;
    tb_time_t silent_until;
    int unsigned dead_slices;
    int unsigned live_slices;

    env = new("tb_top_dead_midrun", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 500_000;
    env.start();

    // A window longer than the timeout, so that the dead link never forces a depth close
    set = tb_default_set();
    set.slice_ticks = 128;
    set.window = 16;
    env.set_traffic(24'hFF_FFFF, 20.0, 1.0, 20.0, 1.0);
    env.set_skew(20, 2);
    env.scoreboard.check_close_delay = 1;
    env.rc.write(RegIrqEnable, 32'h0000_0100);
    env.rc.set_link_timeout(24_000);
    env.start_run(set, 48'h0000_0610_0000, 32'd0);

    // Silence link 3 for 3,000 ticks from tick 1,000 of the run
    silent_from = env.clock.now + 1000;
    silent_until = silent_from + 3000;
    env.fe[3].silence(silent_from, silent_until);
    env.wait_ticks(1000 + 1500);
    env.check_dead_links(24'h00_0000);
    env.wait_ticks(300);
    env.check_dead_links(24'h00_0008);
    env.rc.read(RegIrqStatus, value);
    bw_report::check(value[IrqLinkTimeout], $sformatf("IRQ_STATUS %08h without cause 8", value));

    // Wait past the resume and the next close, then check the readmission
    env.wait_ticks(1200 + 400);
    bw_report::check(env.fe[3].silences == 1, "link 3 was not silenced");
    env.check_dead_links(24'h00_0000);
    env.wait_ticks(10 * 128);
    env.stop_and_check();
    env.check_watermark_closure(24'hFF_FFF7);

    // Count records with link 3 dead and live, and check its timeout was counted once
    foreach (env.model.run.record_dead[k])
    if (env.model.run.record_dead[k][3]) dead_slices++;
    else live_slices++;
    $display("[%0d] link 3 dead at close of %0d slices, live at %0d", env.clock.cycle, dead_slices,
             live_slices);
    bw_report::check(dead_slices > 5 && live_slices > 20, "link 3 dead masks not exercised");
    env.rc.read_link_stats(3, stats);
    bw_report::check(stats.timeouts == 1 && stats.placed > 0, $sformatf(
                     "link 3: %0d timeouts, %0d placed", stats.timeouts, stats.placed));
    env.finish();
  end
endmodule
