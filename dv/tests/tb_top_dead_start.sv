// A link dead from the run start: slices close once it times out

`timescale 1ps / 1ps

module tb_top_dead_start;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    tb_link_stats_t stats;
    bit [31:0] value;
    longint unsigned start_cycle;

    env = new("tb_top_dead_start", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 400_000;
    env.start();

    // A window of 2,048 ticks, longer than the 1,600-tick timeout, so that no
    // slice closes by depth while link 7 is still counted live
    set = tb_default_set();
    set.slice_ticks = 128;
    set.window = 16;
    env.set_traffic(24'hFF_FF7F, 20.0, 1.0, 20.0, 1.0);
    env.set_skew(20, 2);
    env.scoreboard.check_close_delay = 1;
    env.scoreboard.debug_records = 4;
    env.rc.write(RegIrqEnable, 32'h0000_0100);
    env.rc.set_link_timeout(24_000);
    start_cycle = env.clock.cycle;
    env.start_run(set, 48'h0000_0600_0000, 32'd3000);

    // Nothing may close before the timeout, everything waiting closes at it
    env.wait_cycles(20_000);
    bw_report::check(env.scoreboard.records == 0, $sformatf(
                     "%0d records before link 7 timed out", env.scoreboard.records));
    env.check_dead_links(24'h00_0000);
    env.wait_cycles(8_000);
    env.check_dead_links(24'h00_0080);
    env.rc.read(RegIrqStatus, value);
    bw_report::check(value[IrqLinkTimeout], $sformatf("IRQ_STATUS %08h without cause 8", value));
    bw_report::check(harness.apb.irq, "irq low with the timeout cause enabled");

    // Run on with link 7 dead, then drain
    env.wait_ticks(20 * 128);
    env.check_dead_links(24'h00_0080);
    env.stop_and_check();
    env.check_watermark_closure(24'hFF_FF7F);
    env.rc.read_link_stats(7, stats);
    bw_report::check(stats.timeouts == 1 && stats.hits == 0, $sformatf(
                     "link 7: %0d timeouts, %0d hits", stats.timeouts, stats.hits));
    foreach (env.model.run.dead_at_close[k])
    bw_report::check(env.model.run.record_dead.exists(k) && env.model.run.record_dead[k] == 24'h80,
                     $sformatf("slice %0d: dead mask not link 7 alone", k));
    $display("[%0d] link 7 dead at cycle %0d, %0d after the run start; worst record start %0d cycles after its slice could close",
             env.clock.cycle, env.model.run.death_cycle[7], env.model.run.death_cycle[7] - start_cycle,
             env.scoreboard.worst_close_delay);
    env.finish();
  end
endmodule
