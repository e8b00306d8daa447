// Catch-up over hundreds of empty slices

`timescale 1ps / 1ps

module bw_hold_catchup_test #(
    parameter string Name = "tb_top_hold_silence_catchup",
    parameter int unsigned SliceTicks = 16,
    parameter int unsigned Window = 8,
    parameter int unsigned Uplinks = 4,
    parameter int unsigned BeatsPer15 = 15,
    parameter bit Truncate = 1'b0,
    parameter int unsigned LatencyMax = 20,
    parameter int unsigned ReactionTicks = 60,
    parameter bit FullReaction = 1'b1,
    parameter bit KeepHeldHits = 1'b0,
    parameter int unsigned IdleTicks = 16,
    parameter int FastLink = -1,
    parameter int IdleLink = -1,
    parameter int WorstLink = -1,
    parameter int unsigned LinkTimeout = 120_000,
    parameter int unsigned RunTicks = 200,
    parameter int unsigned SilentTicks = 0,
    parameter int unsigned JumpTicks = 0,
    parameter int unsigned TruncateEpochSlices = 0,
    parameter bit StrictPlacement = 1'b0,
    parameter int unsigned ResumedTicks = 1500,
    parameter longint unsigned WatchdogCycles = 400_000
);
  import bw_tb_pkg::*;

  localparam bit [31:0] FirstId = (SilentTicks != 0) ? 32'hFFFF_FF00 : 32'd3000;
  localparam tb_time_t StartTime = 48'h0000_1500_0000;
  localparam bit [23:0] AllLinks = 24'hFF_FFFF;
  localparam int unsigned ReactionLimitCycles = 80 * 15;
  localparam int unsigned QuietTicks = 60;
  localparam int unsigned OthersPauseTicks = 40;
  localparam int unsigned CommitAhead = 4;
  localparam int unsigned JumpAfterEpoch = 13;

  // Watch fe_hold and the link words: hold rises after the gap, hit words sent
  // past the 80-tick reaction, the Word format burst, and the worst link
  class catchup_watch extends bw_env_hook;
    bit [23:0] last_hold;
    bit after_gap;
    bit [23:0] held_after_gap;
    longint unsigned rise_cycle[24];
    int unsigned late_hit_words[24];
    int unsigned tick_words[24][15];
    int burst[24][15];
    int burst_peak[24];

    // Worst link, from its first word after the gap to the first fall of its hold
    int worst = -1;
    bit worst_started;
    bit worst_held_early;
    bit worst_done;
    longint unsigned worst_first_cycle;
    longint unsigned worst_rise_cycle;
    longint unsigned worst_last_hit_cycle;
    int unsigned worst_entries;
    int unsigned worst_entries_at_last_hit;
    int unsigned worst_words;
    int unsigned worst_words_at_last_hit;
    longint unsigned last_word_cycle;
    int unsigned run_length;
    int unsigned longest_run;

    // Keep the hold edges and the burst of every span of whole ticks. Each of the
    // 15 phases ends a 15-cycle span every cycle in turn, and keeps the best run
    // of spans ending there.
    virtual function void cycle(bw_env env);
      int phase;
      phase = int'((env.clock.cycle + 1) % 15);
      for (int l = 0; l < 24; l++) begin
        if (env.phy.hold[l] && !last_hold[l]) begin
          rise_cycle[l] = env.clock.cycle;
          if (after_gap) held_after_gap[l] = 1'b1;
          if (l == worst && worst_started && worst_rise_cycle == 0)
            worst_rise_cycle = env.clock.cycle;
        end
        if (!env.phy.hold[l] && last_hold[l] && l == worst && worst_rise_cycle != 0)
          worst_done = 1;
        if (burst[l][phase] < 0) burst[l][phase] = 0;
        burst[l][phase] += int'(tick_words[l][phase]) - 1;
        if (burst[l][phase] > burst_peak[l]) burst_peak[l] = burst[l][phase];
        tick_words[l][phase] = 0;
      end
      last_hold = env.phy.hold;
    endfunction

    virtual function void word(bw_env env, int unsigned link, tb_word_t word);
      bit hit;
      bit idle;
      hit = !word.ctrl;
      idle = word.ctrl && word.data[31:28] == 4'h5;
      foreach (tick_words[link][phase]) tick_words[link][phase]++;

      // Count hit words sent while held past the reaction a front end is allowed
      if (hit && last_hold[link] && env.clock.cycle > rise_cycle[link] + ReactionLimitCycles)
        late_hit_words[link]++;

      // Follow the worst link's words from its first one after the gap
      if (link != worst || !after_gap || worst_done) return;
      if (!worst_started) begin
        worst_started = 1;
        worst_first_cycle = env.clock.cycle;
        if (last_hold[link]) begin
          worst_held_early = 1;
          worst_rise_cycle = rise_cycle[link];
        end
      end
      if (env.clock.cycle == last_word_cycle + 1) run_length++;
      else run_length = 1;
      last_word_cycle = env.clock.cycle;
      if (run_length > longest_run) longest_run = run_length;
      worst_words++;
      if (hit || idle) worst_entries++;
      if (hit) begin
        worst_last_hit_cycle = env.clock.cycle;
        worst_entries_at_last_hit = worst_entries;
        worst_words_at_last_hit = worst_words;
      end
    endfunction
  endclass

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;
  catchup_watch watch;
  tb_param_set_t set;

  // Read NEWEST_SLICE as a slice index of the run
  task automatic read_newest(output int index);
    bit [31:0] newest;
    env.rc.read(RegNewestSlice, newest);
    index = int'(newest - FirstId);
  endtask

  // Commit a set for a slice and require that it is accepted
  task automatic commit_set(tb_param_set_t staged, bit [31:0] target);
    bit accepted;
    int unsigned reason;
    env.rc.stage_set(staged);
    env.rc.commit_at_slice(target, accepted, reason);
    bw_report::check(accepted, $sformatf("commit of %s for slice %0d refused with reason %0d",
                                         staged.policy ? "TRUNCATE" : "HOLD", target, reason));
  endtask

  // Stop new hits, let every front end send what it holds, then silence them all
  task automatic silence_links(output tb_time_t resume_tick);
    env.drain_front_ends(200);
    resume_tick = env.clock.now + 1 + SilentTicks;
    foreach (env.fe[l]) begin
      env.fe[l].silence(env.clock.now + 1, resume_tick);
      env.fe[l].quiet = (l == IdleLink);
    end
    watch.after_gap = 1;
    $display("[%0d] %s: every front end silent from tick %0h for %0d ticks", env.clock.cycle, Name,
             env.clock.now + 1, SilentTicks);
  endtask

  // Move the detector's clock with one TIME message while every front end
  // pauses for six cycles. A worst link first drains and recovers its burst
  // credit, and the others pause until its burst has gone, so no other link
  // starts the catch-up or fills the slot ring ahead of it.
  task automatic jump_links(output tb_time_t resume_tick);
    int unsigned pause;
    pause = 6;
    if (WorstLink >= 0) begin
      env.fe[WorstLink].quiet = 1;
      adm.run_ticks(QuietTicks, 20);
      while (env.fe[WorstLink].words.size() != 0) env.wait_cycles(1);
      env.fe[WorstLink].quiet = 0;
      env.fe[WorstLink].burst_gather = env.fe[WorstLink].burst_words;
      pause = 15 * OthersPauseTicks;
    end
    foreach (env.fe[l]) env.fe[l].pause_until = env.clock.cycle + ((l == WorstLink) ? 6 : pause);
    env.jump_time(JumpTicks);
    watch.after_gap = 1;
    resume_tick = env.clock.now;
  endtask

  // Switch to a TRUNCATE epoch a few slices on, arm a HOLD epoch far beyond
  // it, and run until the window is a few slices into the TRUNCATE epoch
  task automatic truncate_epoch();
    tb_param_set_t truncate_set;
    int newest;
    bit [31:0] first_truncate;
    read_newest(newest);
    first_truncate = FirstId + newest + CommitAhead;
    truncate_set = set;
    truncate_set.policy = 1'b1;
    commit_set(truncate_set, first_truncate);
    env.rc.wait_epoch(1);
    commit_set(set, first_truncate + TruncateEpochSlices);
    do begin
      adm.run_ticks(1, 1);
      read_newest(newest);
    end while (FirstId + newest < first_truncate + JumpAfterEpoch && env.clock.cycle < WatchdogCycles / 2);
    $display("[%0d] %s: TRUNCATE from slice %0d, HOLD armed for slice %0d, newest slice %0d",
             env.clock.cycle, Name, first_truncate, first_truncate + TruncateEpochSlices,
             FirstId + newest);
  endtask

  initial begin
    tb_param_set_t source_set;
    tb_time_t resume_tick;
    bit [23:0] expected_dead;
    bit [31:0] newest;
    int newest_before;
    int newest_after;
    int unsigned settle_ticks;
    int unsigned late_words;
    int unsigned worst_burst;
    int unsigned overflows;
    int unsigned stale;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    watch = new();
    watch.worst = WorstLink;
    env.add_hook(watch);
    adm.expect_hold = !Truncate;

    // Under TRUNCATE the slot ring or the filling receivers of the waiting
    // links must set overload while the window catches up after the jump
    adm.expect_overload = Truncate && JumpTicks != 0;
    adm.start_hold_run(WatchdogCycles, LinkTimeout, .beats_per_15(BeatsPer15),
                       .truncate(Truncate || TruncateEpochSlices != 0));

    // Default thresholds, 0.6 hits per tick on every link
    set = adm.hold_set(SliceTicks, Window, Truncate);
    set.uplinks = Uplinks;
    adm.hold_traffic(30.0, 20.0, 1, 3, LatencyMax);
    if (KeepHeldHits) adm.keep_held_hits(ReactionTicks);
    foreach (env.fe[l]) begin
      env.fe[l].hold_reaction = ReactionTicks;
      env.fe[l].hold_worst_case = FullReaction;
      env.fe[l].hold_by_last_word = 1;
      env.fe[l].idle_interval = IdleTicks;
    end

    // One link at 0.8 hits per tick
    if (FastLink >= 0) env.fe[FastLink].source = new(40.0, 1.0, 10.0, 1.0, 1);

    // One link at the full word rate that reacts at the last tick allowed
    if (WorstLink >= 0) begin
      env.fe[WorstLink].full_rate = 1;
      env.fe[WorstLink].jitter = 0;
      env.fe[WorstLink].gap_chance = 0.0;
      env.fe[WorstLink].hold_reaction = 80;
      env.fe[WorstLink].hold_worst_case = 1;
      env.fe[WorstLink].keep_held_hits = 0;
    end
    $display(
        "[%0d] %s: %s, %0d-tick slices, window %0d, %0d uplinks, lag 3 to %0d ticks, hold obeyed %s %0d ticks%s, an idle every %0d ticks, LINK_TIMEOUT %0d",
        env.clock.cycle, Name, Truncate ? "TRUNCATE" : "HOLD", SliceTicks, Window, Uplinks,
        LatencyMax, FullReaction ? "at the last of" : "within", ReactionTicks,
        KeepHeldHits ? " keeping held hits" : "", IdleTicks, LinkTimeout);
    env.start_run(set, StartTime, FirstId);
    if (IdleLink >= 0) env.fe[IdleLink].quiet = 1;
    adm.run_ticks(RunTicks - ((JumpTicks != 0 && WorstLink >= 0) ? QuietTicks : 0), 50);
    if (TruncateEpochSlices != 0) truncate_epoch();

    if (SilentTicks != 0) begin
      // Stay silent while local time runs on, and once any link that times out
      // is dead, see the window stand still
      silence_links(resume_tick);
      settle_ticks = (15 * longint'(SilentTicks) > LinkTimeout) ? LinkTimeout / 15 + 300 : 0;
      if (settle_ticks < 2500) settle_ticks = 2500;
      adm.run_ticks(settle_ticks, 250);
      read_newest(newest_before);
      while (env.clock.now + 50 < resume_tick) adm.run_ticks(50, 50);
      expected_dead = (15 * longint'(SilentTicks) > LinkTimeout) ? AllLinks : '0;
      env.check_dead_links(expected_dead);
      read_newest(newest_after);
      bw_report::check(newest_after == newest_before, $sformatf(
                       "newest slice moved from %0d to %0d while every link was silent",
                       FirstId + newest_before, FirstId + newest_after));
      while (env.clock.now < resume_tick) env.wait_ticks(1);
    end else begin
      read_newest(newest_before);
      jump_links(resume_tick);
    end
    $display("[%0d] %s: links go on from tick %0h, %0d slices past newest slice %0d",
             env.clock.cycle, Name, resume_tick,
             int'((resume_tick - env.model.slice_start(newest_before)) / SliceTicks),
             FirstId + newest_before);

    // Let the window catch up and run on
    adm.run_ticks(ResumedTicks, 100);
    adm.check_caught_up(newest, resume_tick);
    $display("[%0d] %s: newest slice %0d after %0d ticks", env.clock.cycle, Name, newest,
             ResumedTicks);
    env.check_dead_links('0);

    // Under HOLD every link waited beyond the window long enough to be held
    $display("[%0d] %s: links held after the gap %06h", env.clock.cycle, Name,
             watch.held_after_gap);
    if (!Truncate && TruncateEpochSlices == 0)
      bw_report::check(watch.held_after_gap == AllLinks, $sformatf(
                       "links %06h never held while the window caught up",
                       AllLinks & ~watch.held_after_gap));

    // Stop, drain and account for every hit
    adm.drain_hold_run();
    adm.check_hold_run(.judge(SilentTicks != 0), .truncate(Truncate || TruncateEpochSlices != 0));

    // Every front end kept to the Word format and to its reaction
    late_words = 0;
    worst_burst = 0;
    for (int l = 0; l < 24; l++) begin
      late_words += watch.late_hit_words[l];
      if (watch.burst_peak[l] > worst_burst) worst_burst = watch.burst_peak[l];
    end
    $display("[%0d] %s: largest burst %0d words above one a tick, %0d hit words past the 80-tick reaction",
             env.clock.cycle, Name, worst_burst, late_words);
    bw_report::check(worst_burst <= 24, $sformatf(
                     "a front end sent %0d words above one a tick", worst_burst));
    bw_report::check(late_words == 0, $sformatf(
                     "%0d hit words sent more than 80 ticks into a hold", late_words));

    // OVERFLOWS can count idles only, since every good frame arrived
    overflows = 0;
    stale = 0;
    for (int l = 0; l < 24; l++) begin
      tb_link_stats_t stats;
      env.rc.read_link_stats(l, stats);
      overflows += stats.overflows;
      stale += stats.stale;
      bw_report::check(stats.overflows <= adm.idle_words[l], $sformatf(
                       "link %0d: OVERFLOWS %0d with %0d idles sent", l, stats.overflows,
                       adm.idle_words[l]));
    end
    $display("[%0d] %s: OVERFLOWS %0d and STALE %0d on all links", env.clock.cycle, Name,
             overflows, stale);
    if (StrictPlacement)
      bw_report::check(stale == 0, $sformatf("%0d hits counted STALE, every hit must be placed",
                                             stale));

    // The worst link sent its whole burst at once and its last hit at the full reaction
    if (WorstLink >= 0) begin
      $display(
          "[%0d] %s: link %0d: burst of %0d words, fe_hold %0d cycles after its first word, last hit word %0d cycles after fe_hold, %0d words with %0d hits and idles up to it",
          env.clock.cycle, Name, WorstLink, watch.longest_run,
          longint'(watch.worst_rise_cycle) - longint'(watch.worst_first_cycle),
          longint'(watch.worst_last_hit_cycle) - longint'(watch.worst_rise_cycle),
          watch.worst_words_at_last_hit, watch.worst_entries_at_last_hit);
      bw_report::check(watch.longest_run >= env.fe[WorstLink].burst_words, $sformatf(
                       "link %0d sent at most %0d words back to back", WorstLink,
                       watch.longest_run));
      bw_report::check(watch.worst_rise_cycle != 0 && watch.worst_done, $sformatf(
                       "link %0d was not held and released after the jump", WorstLink));
      bw_report::check(!watch.worst_held_early, $sformatf(
                       "link %0d was held before its burst", WorstLink));
      bw_report::check(watch.worst_last_hit_cycle >= watch.worst_rise_cycle + 78 * 15,
                       $sformatf("link %0d stopped hits %0d cycles after fe_hold", WorstLink,
                                 watch.worst_last_hit_cycle - watch.worst_rise_cycle));
    end
    env.finish();
  end
endmodule

// A silence of 300 slices with no link timing out
module tb_top_hold_silence_catchup;
  bw_hold_catchup_test #(
      .Name("tb_top_hold_silence_catchup"),
      .SilentTicks(4800)
  ) test ();
endmodule

// The same at the smallest LINK_TIMEOUT, so every link is dead when it resumes
module tb_top_hold_silence_catchup_dead;
  bw_hold_catchup_test #(
      .Name("tb_top_hold_silence_catchup_dead"),
      .LinkTimeout(26_524),
      .SilentTicks(4800)
  ) test ();
endmodule

module tb_top_hold_jump_catchup;
  bw_hold_catchup_test #(
      .Name("tb_top_hold_jump_catchup"),
      .Window(16),
      .LatencyMax(8),
      .ReactionTicks(80),
      .KeepHeldHits(1'b1),
      .RunTicks(512),
      .JumpTicks(4500)
  ) test ();
endmodule

module tb_top_hold_jump_catchup_two_uplinks;
  bw_hold_catchup_test #(
      .Name("tb_top_hold_jump_catchup_two_uplinks"),
      .SliceTicks(64),
      .Window(8),
      .Uplinks(2),
      .LatencyMax(8),
      .ReactionTicks(80),
      .KeepHeldHits(1'b1),
      .RunTicks(512),
      .JumpTicks(4500)
  ) test ();
endmodule

// One link at the full word rate bursts 24 words at one a cycle as its items
// start to wait, and stops hits only at the end of the 80-tick reaction. The
// 500 empty slices keep the window catching up for longer than that.
module tb_top_hold_worst_burst;
  bw_hold_catchup_test #(
      .Name("tb_top_hold_worst_burst"),
      .LatencyMax(8),
      .ReactionTicks(80),
      .RunTicks(512),
      .JumpTicks(8000),
      .WorstLink(5)
  ) test ();
endmodule

// After 600 silent slices link 1 sends idles only and races ahead of link 0,
// whose receiver still holds the hits of the oldest open slices
module tb_top_hold_replay_sparse;
  bw_hold_catchup_test #(
      .Name("tb_top_hold_replay_sparse"),
      .LatencyMax(8),
      .IdleTicks(8),
      .FastLink(0),
      .IdleLink(1),
      .SilentTicks(9600),
      .StrictPlacement(1'b1),
      .WatchdogCycles(600_000)
  ) test ();
endmodule

// A TRUNCATE epoch whose window catches up 500 slices toward the links' hits
// in an armed HOLD epoch. The slot ring sets overload, and the closes then
// come about 68 cycles apart, so the catch-up takes about 2,300 ticks.
module tb_top_hold_truncate_epoch_catchup;
  bw_hold_catchup_test #(
      .Name("tb_top_hold_truncate_epoch_catchup"),
      .IdleTicks(8),
      .LatencyMax(8),
      .ReactionTicks(80),
      .RunTicks(512),
      .TruncateEpochSlices(400),
      .JumpTicks(8000),
      .ResumedTicks(3000)
  ) test ();
endmodule

// The same with one open slice, so that the slot ring stays clear of its
// reserve and no overload comes to drop the waiting hits under TRUNCATE
module tb_top_hold_truncate_epoch_one_slice;
  bw_hold_catchup_test #(
      .Name("tb_top_hold_truncate_epoch_one_slice"),
      .Window(1),
      .IdleTicks(8),
      .LatencyMax(8),
      .ReactionTicks(80),
      .RunTicks(512),
      .TruncateEpochSlices(400),
      .JumpTicks(8000)
  ) test ();
endmodule

// The uplinks at the serializer's line rate pace the empty closes. The slot
// ring sets overload early, and the closes then come about 68 cycles apart,
// so the catch-up takes about 2,800 ticks.
module tb_top_truncate_long_jump;
  bw_hold_catchup_test #(
      .Name("tb_top_truncate_long_jump"),
      .BeatsPer15(4),
      .IdleTicks(8),
      .Truncate(1'b1),
      .LatencyMax(8),
      .ReactionTicks(80),
      .RunTicks(512),
      .JumpTicks(9000),
      .ResumedTicks(3500)
  ) test ();
endmodule

// Overload can come from the slot ring early in the catch-up, and the closes
// are then about 68 cycles apart while the links run on, so the catch-up can
// take about 3,600 ticks
module tb_top_truncate_long_jump_one_slice;
  bw_hold_catchup_test #(
      .Name("tb_top_truncate_long_jump_one_slice"),
      .Truncate(1'b1),
      .Window(1),
      .IdleTicks(8),
      .LatencyMax(8),
      .ReactionTicks(80),
      .RunTicks(512),
      .JumpTicks(9000),
      .ResumedTicks(4100)
  ) test ();
endmodule

// Every front end sends an idle whenever it has nothing else, so a waiting
// receiver fills at almost one item a tick, and the catch-up of about 1,900
// slices runs mostly in the drop state
module tb_top_truncate_long_jump_busy;
  bw_hold_catchup_test #(
      .Name("tb_top_truncate_long_jump_busy"),
      .Truncate(1'b1),
      .Window(1),
      .IdleTicks(1),
      .LatencyMax(8),
      .ReactionTicks(80),
      .RunTicks(512),
      .JumpTicks(30000),
      .ResumedTicks(9000),
      .WatchdogCycles(800_000)
  ) test ();
endmodule
