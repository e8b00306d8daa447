// A removed link resumes beyond the window with the others dead

`timescale 1ps / 1ps

module tb_top_removed_dead_gap;
  import bw_tb_pkg::*;

  localparam string Name = "tb_top_removed_dead_gap";
  localparam bit [23:0] FirstMask = 24'h00_020F;
  localparam int unsigned RemovedLink = 9;
  localparam int unsigned SliceTicks = 16;
  localparam int unsigned Window = 2;
  localparam int unsigned GapFrom = 12;
  localparam int unsigned GapTicks = 44;
  localparam int unsigned Timeout = 6000;
  localparam bit [31:0] FirstId = 32'd9000;
  localparam tb_time_t StartTime = 48'h0000_1200_0000;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    tb_link_stats_t stats;
    bit accepted;
    int unsigned reason;
    bit [31:0] newest;
    bit [31:0] target;
    int target_index;
    tb_time_t gap_from;
    bit [23:0] others;
    int unsigned old_epoch_hits;
    int unsigned old_epoch_placed;
    int unsigned polls;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);

    // Links 0 to 3 at moderate load and link 9 at full rate in frames of at
    // most 4 ticks with 4 words queued, so its time at the block trails its
    // own by little
    env.setup_run(set, 600_000, SliceTicks, Window, FirstMask, FirstMask, 2, Timeout);
    others = FirstMask & ~(24'h1 << RemovedLink);
    foreach (env.fe[l]) begin
      env.fe[l].latency = 0;
      env.fe[l].jitter  = 0;
    end
    env.fe[RemovedLink].full_rate = 1;
    env.fe[RemovedLink].full_rate_backlog = 4;
    env.fe[RemovedLink].frame_timeout = 4;
    env.start_run(set, StartTime, FirstId);
    env.wait_ticks(20 * SliceTicks);

    // Silence links 0 to 3 for good and wait until they are dead
    foreach (env.fe[l]) if (others[l]) env.fe[l].silence(env.clock.now + 2);
    env.wait_cycles(Timeout + 2000);
    env.check_dead_links(24'hFF_FFFF & ~(24'h1 << RemovedLink));

    // Remove link 9 from a slice well ahead of it
    target_index = env.model.slice_of(env.clock.now) + 10;
    target = FirstId + 32'(target_index);
    set.link_mask = others;
    env.rc.stage_set(set);
    env.rc.commit_at_slice(target, accepted, reason);
    bw_report::check(accepted, $sformatf(
                     "commit for slice %0d refused with reason %0d", target, reason));
    $display("[%0d] %s: commit removes link %0d from slice %0d", env.clock.cycle, Name,
             RemovedLink, target);

    // Silence link 9 inside the slice before the target, which is the oldest
    // open slice once the target opens. It resumes three slices on, beyond the
    // newest open slice, with only the old slice holding it.
    gap_from = env.model.slice_start(target_index - 1) + GapFrom;
    env.fe[RemovedLink].silence(gap_from, gap_from + GapTicks);
    while (env.clock.now < gap_from + 2) env.wait_ticks(1);
    env.rc.read(RegNewestSlice, newest);
    $display("[%0d] %s: link %0d silent from tick %0h, newest open slice %0d", env.clock.cycle,
             Name, RemovedLink, gap_from, newest);
    bw_report::check(newest == target, $sformatf(
                     "newest open slice %0d, expected the target %0d", newest, target));

    // Its first item after the gap must close the slice before the target by
    // window depth, and no later slice then holds the link
    while (env.clock.now < gap_from + GapTicks + 8) env.wait_ticks(1);
    polls = 0;
    do begin
      env.rc.read(RegNewestSlice, newest);
      polls++;
    end while (newest == target && polls < 100);
    $display("[%0d] %s: newest open slice %0d after the gap", env.clock.cycle, Name, newest);
    bw_report::check(newest == target + 1, $sformatf(
                     "newest open slice %0d after link %0d resumed, expected %0d",
                     newest,
                     RemovedLink,
                     target + 1
                     ));
    bw_report::check(
        env.model.run.oldest == target_index, $sformatf(
        "model: oldest open slice %0d, expected the target", FirstId + env.model.run.oldest));

    // Stop and account for every hit
    env.wait_ticks(8 * SliceTicks);
    env.stop_and_check();
    env.check_pages_idle();

    // Link 9's hits before the target are placed
    foreach (env.model.hits[i]) begin
      tb_hit_t hit;
      hit = env.model.hits[i];
      if (hit.generation != env.model.generation || hit.link != RemovedLink) continue;
      if (hit.slice_index < 0 || hit.slice_index >= target_index) continue;
      old_epoch_hits++;
      if (hit.found) old_epoch_placed++;
    end
    env.rc.read_link_stats(RemovedLink, stats);
    $display(
        "[%0d] %s: link %0d sent %0d hits before slice %0d, %0d placed; SNAP placed %0d masked %0d stale %0d",
        env.clock.cycle, Name, RemovedLink, old_epoch_hits, target, old_epoch_placed, stats.placed,
        stats.masked, stats.stale);
    bw_report::check(old_epoch_placed == old_epoch_hits, $sformatf(
                     "%0d of %0d hits of link %0d before the target are missing",
                     old_epoch_hits - old_epoch_placed,
                     old_epoch_hits,
                     RemovedLink
                     ));
    env.finish();
  end
endmodule
