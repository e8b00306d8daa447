// A link added back while every link of the mask is dead

`timescale 1ps / 1ps

module tb_top_addback_all_dead;
  import bw_tb_pkg::*;

  localparam string Name = "tb_top_addback_all_dead";
  localparam bit [23:0] FirstMask = 24'h00_000F;
  localparam int unsigned AddedLink = 9;
  localparam int unsigned SliceTicks = 256;
  localparam int unsigned Timeout = 6000;
  localparam bit [31:0] FirstId = 32'd40;
  localparam tb_time_t StartTime = 48'h0000_0D00_0000;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    tb_link_stats_t stats;
    bit accepted;
    int unsigned reason;
    bit [31:0] dead;
    bit [31:0] frozen;
    bit [31:0] newest;
    bit [31:0] target;
    int target_index;
    tb_time_t silent_from;
    int unsigned new_epoch_hits;
    int unsigned placed;
    int unsigned polls;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);

    // Links 0 to 3 in the mask and link 9 outside it, all at moderate load
    env.setup_run(set, 1_500_000, SliceTicks, 4, FirstMask, FirstMask | (24'h1 << AddedLink), 2,
                  Timeout);
    env.set_skew(8, 1);
    env.start_run(set, StartTime, FirstId);
    env.wait_ticks(6 * SliceTicks);

    // Silence every link of the mask for good and wait until all of them are dead
    silent_from = env.clock.now + 10;
    foreach (env.fe[l]) if (FirstMask[l]) env.fe[l].silence(silent_from);
    $display("[%0d] %s: links %06h silent from tick %0h", env.clock.cycle, Name, FirstMask,
             silent_from);
    env.wait_cycles(15 * 10 + Timeout + 2000);
    env.rc.read(RegDeadLinks, dead);
    bw_report::check((dead[23:0] & FirstMask) == FirstMask, $sformatf(
                     "DEAD_LINKS %06h, expected every link of %06h", dead[23:0], FirstMask));
    bw_report::check(!dead[AddedLink], $sformatf("DEAD_LINKS %06h shows link %0d", dead[23:0],
                                                 AddedLink));
    bw_report::check(env.model.dead_links() == dead[23:0], $sformatf(
                     "DEAD_LINKS %06h, model %06h", dead[23:0], env.model.dead_links()));

    // The window stands still with no live link in the mask
    env.rc.read(RegNewestSlice, frozen);
    env.wait_ticks(2 * SliceTicks);
    env.rc.read(RegNewestSlice, newest);
    $display("[%0d] %s: newest open slice %0d, then %0d after two periods", env.clock.cycle, Name,
             frozen, newest);
    bw_report::check(newest == frozen, $sformatf(
                     "window moved from %0d to %0d with every link of the mask dead", frozen,
                     newest));

    // Add link 9 back from a slice ahead of both the window and its own time
    target_index = int'(newest - FirstId) + 3;
    if (env.model.run.newest + 1 > target_index) target_index = env.model.run.newest + 1;
    if (env.model.slice_of(env.clock.now) + 2 > target_index)
      target_index = env.model.slice_of(env.clock.now) + 2;
    target = FirstId + 32'(target_index);
    set.link_mask = FirstMask | (24'h1 << AddedLink);
    env.rc.stage_set(set);
    env.rc.commit_at_slice(target, accepted, reason);
    bw_report::check(accepted, $sformatf("commit for slice %0d refused with reason %0d", target,
                                         reason));
    $display("[%0d] %s: commit adds link %0d from slice %0d, %0d slices ahead of the window",
             env.clock.cycle, Name, AddedLink, target, target - newest);

    // The added link's hits of the new epoch must move the window by depth closes
    while (env.clock.now < env.model.slice_start(target_index) + 2 * SliceTicks)
      env.wait_ticks(16);
    polls = 0;
    do begin
      env.rc.read(RegNewestSlice, newest);
      polls++;
    end while (newest < target + 1 && polls < 200);
    $display("[%0d] %s: newest open slice %0d, two periods after slice %0d started",
             env.clock.cycle, Name,
             newest, target);
    bw_report::check(newest > target, $sformatf(
                     "window stands at slice %0d, behind the added link in slice %0d", newest,
                     target + 2));
    env.wait_ticks(8 * SliceTicks);

    // Stop, drain and account for every hit
    env.stop_and_check();
    env.check_pages_idle();

    // Every hit of the added link from the target slice on is in its record
    foreach (env.model.hits[i]) begin
      tb_hit_t hit;
      hit = env.model.hits[i];
      if (hit.generation != env.model.generation || hit.link != AddedLink) continue;
      if (hit.slice_index < target_index) continue;
      new_epoch_hits++;
      if (hit.found) placed++;
    end
    env.rc.read_link_stats(AddedLink, stats);
    $display(
        "[%0d] %s: link %0d sent %0d hits from slice %0d on, %0d placed; SNAP placed %0d masked %0d stale %0d overflows %0d",
        env.clock.cycle, Name, AddedLink, new_epoch_hits, target, placed, stats.placed,
        stats.masked, stats.stale, stats.overflows);
    bw_report::check(new_epoch_hits > 100, $sformatf(
                     "only %0d hits of link %0d from the target slice on", new_epoch_hits,
                     AddedLink));
    bw_report::check(placed == new_epoch_hits, $sformatf(
                     "%0d of %0d hits of link %0d from the target slice on are missing",
                     new_epoch_hits - placed, new_epoch_hits, AddedLink));
    env.finish();
  end
endmodule
