// A removed link alone moves the older slices

`timescale 1ps / 1ps

module tb_top_removed_all_dead;
  import bw_tb_pkg::*;

  localparam string Name = "tb_top_removed_all_dead";
  localparam bit [23:0] FirstMask = 24'h00_020F;
  localparam int unsigned RemovedLink = 9;
  localparam int unsigned RemovedLag = 90;
  localparam int unsigned SliceTicks = 64;
  localparam int unsigned Window = 4;
  localparam int unsigned Timeout = 26_524;
  localparam bit [31:0] FirstId = 32'd700;
  localparam tb_time_t StartTime = 48'h0000_0F00_0000;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    tb_link_stats_t stats;
    bit accepted;
    int unsigned reason;
    bit [31:0] newest;
    bit [31:0] dead;
    bit [31:0] target;
    int target_index;
    tb_time_t silent_from;
    tb_time_t deadline;
    bit [23:0] others;
    int unsigned old_epoch_hits;
    int unsigned old_epoch_placed;
    int unsigned later_hits;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);

    // Links 0 to 3 lead at moderate load, link 9 follows 90 ticks behind at full rate
    env.setup_run(set, 1_000_000, SliceTicks, Window, FirstMask, FirstMask, 2, Timeout);
    others = FirstMask & ~(24'h1 << RemovedLink);
    foreach (env.fe[l]) begin
      env.fe[l].latency = tb_range(0, 4);
      env.fe[l].jitter  = 1;
    end
    env.fe[RemovedLink].latency = RemovedLag;
    env.fe[RemovedLink].full_rate = 1;
    env.fe[RemovedLink].burst_words = 40;
    env.start_run(set, StartTime, FirstId);
    env.wait_ticks(8 * SliceTicks);

    // Remove link 9 from a slice eight ahead of the leading links
    target_index = env.model.slice_of(env.clock.now) + 8;
    target = FirstId + 32'(target_index);
    env.rc.read(RegNewestSlice, newest);
    bw_report::check(target_index > env.model.run.newest, $sformatf(
                     "target %0d is not beyond the model's newest slice %0d",
                     target,
                     FirstId + env.model.run.newest
                     ));
    set.link_mask = others;
    env.rc.stage_set(set);
    env.rc.commit_at_slice(target, accepted, reason);
    bw_report::check(accepted, $sformatf(
                     "commit for slice %0d refused with reason %0d", target, reason));
    $display("[%0d] %s: newest open slice %0d, commit removes link %0d from slice %0d",
             env.clock.cycle, Name, newest, RemovedLink, target);

    // Silence the leading links in the middle of the slice two before the
    // target, once the target has opened. Link 9 then passes them and runs
    // beyond the window while the two slices before the target wait for them.
    silent_from = env.model.slice_start(target_index - 2) + SliceTicks / 2;
    foreach (env.fe[l]) if (others[l]) env.fe[l].silence(silent_from + env.fe[l].latency);
    $display("[%0d] %s: links %06h silent from tick %0h", env.clock.cycle, Name, others,
             silent_from);

    // The removed link's waiting items close both slices by window depth long
    // before the leading links are declared dead
    deadline = env.model.slice_start(target_index + Window - 1) + RemovedLag + 2 * SliceTicks;
    while (env.clock.now < deadline) env.wait_ticks(16);
    env.rc.read(RegNewestSlice, newest);
    env.rc.read(RegDeadLinks, dead);
    $display("[%0d] %s: newest open slice %0d, dead links %06h", env.clock.cycle, Name, newest,
             dead[23:0]);
    bw_report::check((dead[23:0] & others) == 0, $sformatf(
                     "DEAD_LINKS %06h before the leading links could time out", dead[23:0]));
    bw_report::check(
        newest >= target + Window - 1, $sformatf(
        "window stands at slice %0d, expected slice %0d open", newest, target + Window - 1));
    bw_report::check(env.model.run.oldest >= target_index, $sformatf(
                     "model: slice %0d still open", FirstId + env.model.run.oldest));

    // Let the leading links die, then stop and account for every hit. Links
    // outside the mask never sent a word, so they are dead too.
    env.wait_cycles(Timeout + 2000);
    env.check_dead_links(24'hFF_FFFF & ~(24'h1 << RemovedLink));
    env.stop_and_check();
    env.check_pages_idle();

    // Link 9's hits before the target are placed, later ones are masked
    foreach (env.model.hits[i]) begin
      tb_hit_t hit;
      hit = env.model.hits[i];
      if (hit.generation != env.model.generation || hit.link != RemovedLink) continue;
      if (hit.slice_index < 0) continue;
      if (hit.slice_index >= target_index) begin
        later_hits++;
        continue;
      end
      old_epoch_hits++;
      if (hit.found) old_epoch_placed++;
    end
    env.rc.read_link_stats(RemovedLink, stats);
    $display(
        "[%0d] %s: link %0d sent %0d hits before slice %0d, %0d placed, and %0d later; SNAP placed %0d masked %0d stale %0d overflows %0d",
        env.clock.cycle, Name, RemovedLink, old_epoch_hits, target, old_epoch_placed, later_hits,
        stats.placed, stats.masked, stats.stale, stats.overflows);
    bw_report::check(later_hits > 1000, $sformatf(
                     "only %0d hits of link %0d after the target", later_hits, RemovedLink));
    bw_report::check(old_epoch_placed == old_epoch_hits, $sformatf(
                     "%0d of %0d hits of link %0d before the target are missing",
                     old_epoch_hits - old_epoch_placed,
                     old_epoch_hits,
                     RemovedLink
                     ));
    bw_report::check(stats.overflows == 0, $sformatf(
                     "link %0d: %0d receiver overflows", RemovedLink, stats.overflows));
    env.finish();
  end
endmodule
