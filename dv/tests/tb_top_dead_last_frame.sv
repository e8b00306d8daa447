// A lagging link's last frame before it falls silent

`timescale 1ps / 1ps

module tb_top_dead_last_frame;
  import bw_tb_pkg::*;

  localparam int unsigned SilentLink = 14;
  localparam int unsigned SilentLag = 1660;
  localparam int unsigned SmallestTimeout = 26_524;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    tb_link_stats_t stats;
    tb_time_t end_from;
    longint unsigned trailer_cycle;
    int unsigned frame_hits;
    int unsigned frame_placed;
    int waiting;

    env = new("tb_top_dead_last_frame", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 900_000;
    env.start();

    // Keep every link at one word per tick, so the router serves the silent link's
    // last frame among 23 busy links, and hold slices for 2,048 ticks
    set = tb_default_set();
    set.slice_ticks = 128;
    set.window = 16;
    env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
    env.set_skew(200, 4);
    foreach (env.fe[l]) begin
      env.fe[l].full_rate = 1;
      env.fe[l].burst_words = 40;
    end
    env.fe[SilentLink].latency = SilentLag;
    env.rc.set_link_timeout(SmallestTimeout);
    env.start_run(set, 48'h0000_0A00_0000, 32'd0);
    env.wait_ticks(3000);

    // End the link with its next whole frame
    end_from = env.clock.now;
    env.fe[SilentLink].end_with_frame(end_from);
    while (!env.fe[SilentLink].ended || env.fe[SilentLink].words.size() != 0) env.wait_cycles(1);
    trailer_cycle = env.model.last_word_cycle[SilentLink];
    $display("[%0d] link %0d sent its last frame (time %0h) with its trailer at cycle %0d, lag %0d cycles, due dead at %0d",
             env.clock.cycle, SilentLink, env.fe[SilentLink].last_frame_time, trailer_cycle,
             env.model.link_age(SilentLink, trailer_cycle), env.model.dead_from(SilentLink));
    bw_report::check(env.model.link_age(SilentLink, trailer_cycle) > 15 * SilentLag &&
                     env.model.dead_from(SilentLink) < trailer_cycle + 2 * 1024, $sformatf(
                     "link %0d: the last frame does not come near the limit", SilentLink));

    // Run past its death, stop, and check every record and counter
    env.wait_ticks(30 * set.slice_ticks);
    env.check_dead_links(24'h1 << SilentLink);
    env.stop_and_check();
    env.check_watermark_closure(24'hFF_FFFF & ~(24'h1 << SilentLink));

    // Every hit of the last frame was placed, and some slice waited for the link
    foreach (env.model.hits[i]) begin
      if (env.model.hits[i].link != SilentLink || env.model.hits[i].commit_cycle != trailer_cycle)
        continue;
      frame_hits++;
      if (env.model.hits[i].found) frame_placed++;
    end
    waiting = 0;
    foreach (env.model.run.record_dead[k]) if (env.model.run.record_dead[k][SilentLink]) waiting++;
    $display("[%0d] link %0d: %0d of the %0d hits of its last frame placed, %0d slices closed with it dead",
             env.clock.cycle, SilentLink, frame_placed, frame_hits, waiting);
    bw_report::check(frame_hits != 0 && frame_placed == frame_hits, $sformatf(
                     "link %0d: %0d of the %0d hits of its last frame placed",
                     SilentLink, frame_placed, frame_hits));
    bw_report::check(waiting != 0, "no slice closed with the silent link dead");
    env.rc.read_link_stats(SilentLink, stats);
    bw_report::check(stats.stale == 0 && stats.timeouts == 1, $sformatf(
                     "link %0d: %0d stale, %0d timeouts", SilentLink, stats.stale,
                     stats.timeouts));
    env.check_no_loss();
    env.finish();
  end
endmodule
