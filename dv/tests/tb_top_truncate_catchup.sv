// TRUNCATE catch-ups with waiting receivers

`timescale 1ps / 1ps

module bw_truncate_catchup_test #(
    parameter string Name = "tb_top_truncate_jump_two_uplinks",
    parameter int unsigned SliceTicks = 16,
    parameter int unsigned Window = 1,
    parameter int unsigned Uplinks = 4,
    parameter int unsigned BeatsPer15 = 15,
    parameter int unsigned LatencyMax = 8,
    parameter int unsigned IdleTicks = 8,
    parameter int unsigned RunTicks = 512,
    parameter int unsigned IdleOnlyTicks = 120,
    parameter int unsigned JumpTicks = 9000,
    parameter int unsigned SilentTicks = 0,
    parameter int DeadLink = -1,
    parameter bit [23:0] HitLinks = 24'hFF_FFFF,
    parameter bit FullRate = 1'b0,
    parameter bit [23:0] LaggingLinks = 24'h00_0000,
    parameter int unsigned LaggingTicks = 800,
    parameter int unsigned HoldAheadSlices = 0,
    parameter bit ExpectOverload = 1'b1,
    parameter int unsigned LinkTimeout = 120_000,
    // Time for a catch-up whole in the drop state, at 68 cycles a close while
    // the links run on
    parameter int unsigned ResumedTicks =
        (15 * (SilentTicks != 0 ? SilentTicks : JumpTicks) / (15 * SliceTicks - 68)) * 68 / 15 + 500,
    parameter longint unsigned WatchdogCycles = 400_000
);
  import bw_tb_pkg::*;

  localparam bit [31:0] FirstId = 32'd3000;
  localparam tb_time_t StartTime = 48'h0000_1500_0000;
  localparam bit [23:0] AllLinks = 24'hFF_FFFF;

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;
  tb_param_set_t set;
  int hold_target = -1;

  // Read NEWEST_SLICE as a slice index of the run
  task automatic read_newest(output int index);
    bit [31:0] newest;
    env.rc.read(RegNewestSlice, newest);
    index = int'(newest - FirstId);
  endtask

  // Stop new hits, let the front ends send what they hold, and silence them all
  task automatic silence_links(output tb_time_t resume_tick);
    int newest_before;
    int newest_after;
    bit [23:0] expected_dead;
    env.drain_front_ends(200);
    resume_tick = env.clock.now + 1 + SilentTicks;
    foreach (env.fe[l]) env.fe[l].silence(env.clock.now + 1, resume_tick);
    resume_hits();
    $display("[%0d] %s: every front end silent from tick %0h for %0d ticks", env.clock.cycle, Name,
             env.clock.now + 1, SilentTicks);

    // Once the links that time out are dead the window must stand still
    adm.run_ticks(LinkTimeout / 15 + 300, 250);
    read_newest(newest_before);
    while (env.clock.now + 50 < resume_tick) adm.run_ticks(50, 50);
    expected_dead = (15 * longint'(SilentTicks) > LinkTimeout) ? AllLinks : '0;
    env.check_dead_links(expected_dead);
    read_newest(newest_after);
    bw_report::check(newest_after == newest_before, $sformatf(
                     "newest slice moved from %0d to %0d while every link was silent",
                     FirstId + newest_before, FirstId + newest_after));
    while (env.clock.now < resume_tick) env.wait_ticks(1);
  endtask

  // Arm a commit to HOLD far beyond the window and size the jump so that the
  // leading links resume just inside its target and the lagging ones well
  // before it
  task automatic arm_hold(output longint unsigned jump);
    tb_param_set_t hold_set;
    bit accepted;
    int unsigned reason;
    int newest;
    tb_time_t target_start;
    read_newest(newest);
    hold_target = newest + int'(HoldAheadSlices);
    hold_set = set;
    hold_set.policy = 1'b0;
    env.rc.stage_set(hold_set);
    env.rc.commit_at_slice(FirstId + hold_target, accepted, reason);
    bw_report::check(accepted, $sformatf("commit of HOLD for slice %0d refused with reason %0d",
                                         FirstId + hold_target, reason));

    // Jump only once the block has found the target's start. Until then the
    // wait rule holds every waiting link.
    env.wait_cycles(2 * HoldAheadSlices + 150);
    target_start = env.model.slice_start(hold_target);
    jump = longint'(target_start - env.clock.now) + LatencyMax + 2;
    $display("[%0d] %s: HOLD armed for slice %0d at %0h, newest slice %0d", env.clock.cycle, Name,
             FirstId + hold_target, target_start, FirstId + newest);
  endtask

  // Move the detector's clock with one TIME message while every front end
  // pauses for six cycles, and bring a silent link back at the new time
  task automatic jump_links(longint unsigned jump, output tb_time_t resume_tick);
    foreach (env.fe[l]) env.fe[l].pause_until = env.clock.cycle + 6;
    env.jump_time(jump);
    if (DeadLink >= 0) env.fe[DeadLink].resume(env.clock.now);
    resume_hits();
    resume_tick = env.clock.now;
  endtask

  // Let the hit links go on, at one word per tick where asked
  function automatic void resume_hits();
    foreach (env.fe[l]) begin
      env.fe[l].quiet = !HitLinks[l];
      if (!FullRate || !HitLinks[l]) continue;
      env.fe[l].full_rate = 1;
      env.fe[l].jitter = 0;
      env.fe[l].gap_chance = 0.0;
    end
  endfunction

  // Sort the hits of the HOLD epoch by outcome, for the leading and the lagging
  // links. Heads in the slices of an armed commit to HOLD are never dropped, so
  // no slice of that epoch may be truncated.
  function automatic void check_hold_epoch();
    int unsigned total[2];
    int unsigned placed[2];
    int unsigned truncated[2];
    bw_run_info run;
    run = env.model.run;
    foreach (env.model.hits[i]) begin
      tb_hit_t hit;
      int group;
      hit = env.model.hits[i];
      if (hit.generation != env.model.generation || hit.slice_index < hold_target) continue;
      group = LaggingLinks[hit.link];
      total[group]++;
      if (hit.found) placed[group]++;
      else if (run.truncated.exists(hit.slice_index)) truncated[group]++;
    end
    for (int group = 0; group < 2; group++)
      $display("[%0d] %s: HOLD epoch, %s links: %0d hits, %0d placed, %0d in truncated slices, %0d neither",
               env.clock.cycle, Name, group ? "lagging" : "leading", total[group], placed[group],
               truncated[group], total[group] - placed[group] - truncated[group]);
    bw_report::check(truncated[0] + truncated[1] == 0, $sformatf(
                     "%0d hits of the HOLD epoch in truncated slices", truncated[0] + truncated[1]));
  endfunction

  initial begin
    tb_time_t resume_tick;
    bit [31:0] newest;
    bit [31:0] truncated;
    longint unsigned jump;
    int newest_before;
    int unsigned overflows;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    adm.expect_overload = ExpectOverload;
    adm.expect_hold = HoldAheadSlices != 0;
    adm.start_hold_run(WatchdogCycles, LinkTimeout, .beats_per_15(BeatsPer15), .truncate(1'b1));

    // Default thresholds, 0.6 hits per tick on every link
    set = adm.hold_set(SliceTicks, Window, 1'b1);
    set.uplinks = Uplinks;
    adm.hold_traffic(30.0, 20.0, 1, 3, LatencyMax);
    foreach (env.fe[l]) begin
      env.fe[l].hold_reaction = 80;
      env.fe[l].hold_worst_case = 1;
      env.fe[l].hold_by_last_word = 1;
      env.fe[l].idle_interval = IdleTicks;
      if (LaggingLinks[l]) env.fe[l].latency = LaggingTicks + tb_range(3, LatencyMax);
    end
    $display(
        "[%0d] %s: TRUNCATE, %0d-tick slices, window %0d, %0d uplinks at %0d beats in 15 cycles, lag 3 to %0d ticks, links %06h %0d ticks further behind, an idle every %0d ticks, LINK_TIMEOUT %0d",
        env.clock.cycle, Name, SliceTicks, Window, Uplinks, BeatsPer15, LatencyMax, LaggingLinks,
        LaggingTicks, IdleTicks, LinkTimeout);
    env.start_run(set, StartTime, FirstId);
    adm.run_ticks(RunTicks, 50);

    // Let one link time out while the others run on
    if (DeadLink >= 0) adm.silence_until_dead(24'(1) << DeadLink, 100, newest);

    // Send idles only for a while, so the records ahead of the gap are short
    if (IdleOnlyTicks != 0) begin
      foreach (env.fe[l]) env.fe[l].quiet = 1;
      $display("[%0d] %s: idles only for %0d ticks", env.clock.cycle, Name, IdleOnlyTicks);
      adm.run_ticks(IdleOnlyTicks, 20);
    end

    // Open the gap
    read_newest(newest_before);
    jump = JumpTicks;
    if (HoldAheadSlices != 0) arm_hold(jump);
    if (SilentTicks != 0) silence_links(resume_tick);
    else jump_links(jump, resume_tick);
    $display("[%0d] %s: links go on from tick %0h, %0d slices past newest slice %0d, hits on %06h",
             env.clock.cycle, Name, resume_tick,
             int'((resume_tick - env.model.slice_start(newest_before)) / SliceTicks),
             FirstId + newest_before, HitLinks);

    // Let the window catch up and run on
    adm.run_ticks(ResumedTicks, 100);
    adm.check_caught_up(newest, env.clock.now - 100);
    $display("[%0d] %s: newest slice %0d after %0d ticks", env.clock.cycle, Name, newest,
             ResumedTicks);
    env.check_dead_links('0);

    // Stop, drain and account for every hit and frame
    adm.drain_hold_run();
    adm.check_hold_run(.judge(1'b0), .truncate(1'b1));
    env.rc.read(bw_adm_reg::SlicesTruncated, truncated);
    if (ExpectOverload)
      bw_report::check(truncated != 0, "no slice truncated after the waiting receivers filled");
    if (hold_target >= 0) check_hold_epoch();

    // OVERFLOWS can count idles only, since every good frame arrived
    overflows = 0;
    for (int l = 0; l < 24; l++) begin
      tb_link_stats_t stats;
      env.rc.read_link_stats(l, stats);
      overflows += stats.overflows;
      bw_report::check(stats.overflows <= adm.idle_words[l], $sformatf(
                       "link %0d: OVERFLOWS %0d with %0d idles sent", l, stats.overflows,
                       adm.idle_words[l]));
    end
    $display("[%0d] %s: OVERFLOWS %0d on all links, SLICES_TRUNCATED %0d", env.clock.cycle, Name,
             overflows, truncated);
    env.finish();
  end
endmodule

// Two uplinks, whose empty records also run the slot ring short
module tb_top_truncate_jump_two_uplinks;
  bw_truncate_catchup_test #(
      .Name("tb_top_truncate_jump_two_uplinks"),
      .Uplinks(2)
  ) test ();
endmodule

module tb_top_truncate_jump_after_idles;
  bw_truncate_catchup_test #(.Name("tb_top_truncate_jump_after_idles")) test ();
endmodule

module tb_top_truncate_jump_window2;
  bw_truncate_catchup_test #(
      .Name("tb_top_truncate_jump_window2"),
      .Window(2)
  ) test ();
endmodule

module tb_top_truncate_jump_window4;
  bw_truncate_catchup_test #(
      .Name("tb_top_truncate_jump_window4"),
      .Window(4)
  ) test ();
endmodule

// Every link silent for 600 slices with no TIME message, so all are dead
// when they resume far ahead of the window
module tb_top_truncate_silence_catchup;
  bw_truncate_catchup_test #(
      .Name("tb_top_truncate_silence_catchup"),
      .SilentTicks(9600),
      .WatchdogCycles(600_000)
  ) test ();
endmodule

// Link 5 times out, then resumes at one word per tick at the jump while the
// other links send idles only, so its receiver alone fills
module tb_top_truncate_dead_resume;
  bw_truncate_catchup_test #(
      .Name("tb_top_truncate_dead_resume"),
      .DeadLink(5),
      .HitLinks(24'h00_0020),
      .FullRate(1'b1),
      .LinkTimeout(26_524),
      .JumpTicks(12000),
      .WatchdogCycles(600_000)
  ) test ();
endmodule

// A commit to HOLD armed 700 slices ahead. Links 12 to 23 lag 800 ticks more,
// so after the jump their heads wait in TRUNCATE slices while the heads of
// links 0 to 11 wait in the HOLD epoch. The wait rule holds every waiting link
// while the commit is armed, so no receiver need fill and set overload.
module tb_top_truncate_hold_armed;
  bw_truncate_catchup_test #(
      .Name("tb_top_truncate_hold_armed"),
      .SliceTicks(64),
      .Window(16),
      .IdleOnlyTicks(900),
      .LaggingLinks(24'hFF_F000),
      .LaggingTicks(800),
      .HoldAheadSlices(700),
      .ExpectOverload(1'b0),
      .ResumedTicks(1500)
  ) test ();
endmodule

// Every front end at one word per tick after a jump of 2,500 slices, so the
// drops must keep up with the full word rate for the whole catch-up
module tb_top_truncate_full_rate_jump;
  bw_truncate_catchup_test #(
      .Name("tb_top_truncate_full_rate_jump"),
      .JumpTicks(40000),
      .FullRate(1'b1),
      .WatchdogCycles(800_000)
  ) test ();
endmodule
