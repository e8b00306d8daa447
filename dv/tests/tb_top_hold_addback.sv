// Links added back under HOLD while their front ends run

`timescale 1ps / 1ps

module bw_hold_addback_test #(
    parameter string Name = "tb_top_hold_addback_near",
    parameter int unsigned FarSlices = 0
);
  import bw_tb_pkg::*;

  localparam int unsigned SliceTicks = 64;
  localparam int unsigned Window = 4;
  localparam bit [23:0] AllLinks = 24'hFF_FFFF;
  localparam bit [23:0] AddedLinks = 24'hF0_0000;
  localparam int unsigned Reserve = (80 + SliceTicks - 1) / SliceTicks + 1;
  localparam int unsigned AfterTargetSlices = 30;
  localparam bit [31:0] FirstId = 32'd9000;
  localparam tb_time_t StartTime = 48'h0000_1700_0000;

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;

  initial begin
    tb_param_set_t set;
    tb_link_stats_t stats;
    bit accepted;
    int unsigned reason;
    int unsigned tries;
    bit [31:0] newest;
    bit [31:0] target;
    int target_index;
    int unsigned added_hits;
    int unsigned added_placed;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    adm.start_hold_run(400_000);

    // HOLD with links 20 to 23 outside the mask. Every front end sends 0.6 hits
    // per tick, the four outside links slightly ahead of the others.
    set = adm.hold_set(SliceTicks, Window);
    set.link_mask = AllLinks & ~AddedLinks;
    env.set_traffic(AllLinks, 30.0, 1.0, 20.0, 1.0);
    foreach (env.fe[l]) begin
      env.fe[l].latency = AddedLinks[l] ? tb_range(0, 2) : tb_range(3, 8);
      env.fe[l].jitter = 1;
    end
    env.start_run(set, StartTime, FirstId);
    adm.run_ticks(20 * SliceTicks, 100);

    // Stage the whole mask
    set.link_mask = AllLinks;
    env.rc.stage_set(set);

    if (FarSlices == 0) begin
      // A target up to the slot reserve after the newest slice is too near
      env.rc.read(RegNewestSlice, newest);
      target = newest + Reserve;
      env.rc.commit_at_slice(target, accepted, reason);
      bw_report::check(!accepted && reason == 11, $sformatf(
                       "commit for slice %0d, %0d after newest slice %0d: accepted %0d, reason %0d, expected code 11",
                       target, Reserve, newest, accepted, reason));

      // Take the nearest target that validation accepts, again if the window
      // moved on during validation
      tries = 0;
      do begin
        env.rc.read(RegNewestSlice, newest);
        target = newest + Reserve + 1;
        env.rc.commit_at_slice(target, accepted, reason);
        tries++;
      end while (!accepted && reason == 11 && tries < 4);
    end else begin
      // Take a target several hundred ticks ahead
      env.rc.read(RegNewestSlice, newest);
      target = newest + FarSlices;
      env.rc.commit_at_slice(target, accepted, reason);
    end
    bw_report::check(accepted, $sformatf("commit for slice %0d refused with reason %0d", target,
                                         reason));
    target_index = int'(target - FirstId);
    $display("[%0d] %s: commit adds links %06h from slice %0d, newest slice %0d, local tick %0h, target start %0h",
             env.clock.cycle, Name, AddedLinks, target, newest, env.clock.now,
             env.model.slice_start(target_index));

    // Run well past the target
    while (env.clock.now < env.model.slice_start(target_index) + AfterTargetSlices * SliceTicks)
      adm.run_ticks(SliceTicks, 100);
    env.rc.wait_epoch(1);

    // Stop, drain and account for every hit
    adm.drain_hold_run();
    adm.check_hold_run();

    // Every hit of the added links from the target's start on is placed
    foreach (env.model.hits[i]) begin
      tb_hit_t hit;
      hit = env.model.hits[i];
      if (hit.generation != env.model.generation || !AddedLinks[hit.link]) continue;
      if (hit.tick_time < env.model.slice_start(target_index)) continue;
      added_hits++;
      if (hit.found) added_placed++;
    end
    env.rc.read_link_stats(20, stats);
    $display("[%0d] %s: added links sent %0d hits from slice %0d on, %0d placed; link 20 SNAP placed %0d masked %0d stale %0d",
             env.clock.cycle, Name, added_hits, target, added_placed, stats.placed, stats.masked,
             stats.stale);
    bw_report::check(added_hits > 1000, $sformatf(
                     "only %0d hits of the added links from the target on", added_hits));
    bw_report::check(added_placed == added_hits, $sformatf(
                     "%0d of %0d hits of the added links from slice %0d on are missing",
                     added_hits - added_placed, added_hits, target));
    env.finish();
  end
endmodule

module tb_top_hold_addback_near;
  bw_hold_addback_test #(.Name("tb_top_hold_addback_near"), .FarSlices(0)) test ();
endmodule

module tb_top_hold_addback_far;
  bw_hold_addback_test #(.Name("tb_top_hold_addback_far"), .FarSlices(12)) test ();
endmodule
