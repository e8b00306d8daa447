// A corrupt header 4,096 ticks ahead just before a silence

`timescale 1ps / 1ps

module tb_top_dead_bad_header;
  import bw_tb_pkg::*;

  localparam int unsigned SilentLink = 11;
  localparam int unsigned SilentLag = 100;
  localparam int unsigned SmallestTimeout = 26_524;
  localparam int unsigned DeathMarginCycles = 200;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    tb_link_stats_t stats;
    longint unsigned due;
    int waiting;

    env = new("tb_top_dead_bad_header", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 600_000;
    env.start();

    // Hold slices for 2,048 ticks, well short of 4,096
    set = tb_default_set();
    set.slice_ticks = 128;
    set.window = 16;
    env.set_traffic(24'hFF_FFFF, 20.0, 1.0, 20.0, 1.0);
    env.set_skew(200, 2);
    env.fe[SilentLink].latency = SilentLag;
    env.rc.set_link_timeout(SmallestTimeout);
    env.start_run(set, 48'h0000_0B00_0000, 32'd0);
    env.wait_ticks(2000);

    // End the link with a frame whose header lies 4,096 ticks ahead and fails its CRC
    env.fe[SilentLink].end_with_frame(env.clock.now, 1);
    while (!env.fe[SilentLink].ended || env.fe[SilentLink].words.size() != 0) env.wait_cycles(1);
    due = env.model.dead_from(SilentLink);
    $display("[%0d] link %0d sent its last frame (time %0h, header %0h) at cycle %0d, due dead at %0d",
             env.clock.cycle, SilentLink, env.fe[SilentLink].last_frame_time,
             env.fe[SilentLink].last_frame_time + 4096, env.model.last_word_cycle[SilentLink], due);
    bw_report::check(env.mirror[SilentLink].crc_errors == 1, $sformatf(
                     "link %0d: %0d CRC errors in the mirror, expected the last frame's",
                     SilentLink, env.mirror[SilentLink].crc_errors));

    // The link dies by the age of its last good time
    while (env.clock.cycle + DeathMarginCycles < due) env.wait_cycles(1);
    env.check_dead_links(24'h00_0000);
    while (env.clock.cycle < due + DeathMarginCycles) env.wait_cycles(1);
    env.check_dead_links(24'h1 << SilentLink);

    // Every slice that waited for it closed at its timeout, none by depth
    env.wait_ticks(20 * set.slice_ticks);
    env.stop_and_check();
    env.check_watermark_closure(24'hFF_FFFF & ~(24'h1 << SilentLink));
    waiting = 0;
    foreach (env.model.run.record_dead[k]) if (env.model.run.record_dead[k][SilentLink]) waiting++;
    bw_report::check(waiting != 0, "no slice closed with the silent link dead");
    env.rc.read_link_stats(SilentLink, stats);
    bw_report::check(stats.crc_errors == 1 && stats.timeouts == 1, $sformatf(
                     "link %0d: %0d CRC errors, %0d timeouts", SilentLink, stats.crc_errors,
                     stats.timeouts));
    env.check_no_loss();
    env.finish();
  end
endmodule
