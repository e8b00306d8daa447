// Held link that falls silent while its hits wait

`timescale 1ps / 1ps

module bw_hold_dead_catchup_test #(
    parameter string Name = "tb_top_hold_dead_catchup",
    parameter bit Truncate = 1'b0,
    parameter int unsigned SilentLink = 5,
    parameter int unsigned SilentLag = 30,
    parameter int unsigned SilentReaction = 60,
    parameter bit SilentFullRate = 1'b0,
    parameter bit SilenceInWindow = 1'b0,
    parameter bit FillReceiver = 1'b0,
    parameter int unsigned SilenceLead = 16,
    parameter int unsigned TruncateSilenceTicks = 60,
    parameter int unsigned LinkTimeout = 1924,
    parameter int unsigned JumpTicks = 9000,
    parameter int unsigned FollowTicks = 1500,
    parameter longint unsigned WatchdogCycles = 400_000
);
  import bw_tb_pkg::*;

  localparam int unsigned SliceTicks = 16;
  localparam int unsigned Window = 8;
  localparam int unsigned Uplinks = 4;
  localparam int unsigned RunTicks = 512;
  localparam int unsigned IdleOnlyTicks = 120;
  localparam int unsigned SilenceLimit = 1024;
  localparam bit [31:0] FirstId = 32'd3000;
  localparam tb_time_t StartTime = 48'h0000_1500_0000;
  localparam bit [23:0] AllLinks = 24'hFF_FFFF;
  localparam bit [23:0] SilentMask = 24'h1 << SilentLink;

  // Watch the holds and newest times of every link, and silence the
  // chosen link once its hits have stopped after the jump
  class dead_watch extends bw_env_hook;
    bit after_gap;
    bit silence_on_hold;
    bit [23:0] last_hold;
    bit [23:0] held_after_gap;
    longint unsigned jump_cycle;
    bit silenced;
    tb_time_t last_newest[24];
    bit newest_known[24];
    longint largest_lag;
    int largest_lag_link = -1;

    // Entries of the silent link since the jump, and the window as last read
    bit count_entries;
    int unsigned entries;
    longint unsigned words_counted;
    int newest_read = -1;
    int first_wait_slice;

    virtual function void cycle(bw_env env);
      bw_run_info run;
      for (int l = 0; l < 24; l++)
      if (after_gap && env.phy.hold[l] && !last_hold[l]) held_after_gap[l] = 1'b1;
      last_hold = env.phy.hold;

      // Keep the largest lag of a newest time at its capture
      run = env.model.run;
      if (run != null) begin
        for (int l = 0; l < 24; l++) begin
          longint lag;
          if (!run.have_newest[l] || (newest_known[l] && run.newest_time[l] == last_newest[l]))
            continue;
          last_newest[l] = run.newest_time[l];
          newest_known[l] = 1;
          lag = env.model.link_age(l, env.clock.cycle);
          if (lag > largest_lag) begin
            largest_lag = lag;
            largest_lag_link = l;
          end
        end
      end

      // Count the silent link's entries. None leaves its receiver while they
      // all wait beyond the window, so once 128 are in, its idles are dropped.
      if (count_entries && after_gap && !silenced &&
          env.link_words[SilentLink] != words_counted) begin
        words_counted = env.link_words[SilentLink];
        entries += env.mirror[SilentLink].out_hit_time.size() +
            env.mirror[SilentLink].out_marker;
        if (entries >= 128 && !env.model.idles_dropped[SilentLink]) begin
          env.model.idles_dropped[SilentLink] = 1;
          $display("[%0d] %s: link %0d receiver full, newest slice at most %0d", env.clock.cycle,
                   Name, SilentLink, FirstId + newest_read);
          bw_report::check(env.fe[SilentLink].hits_held(), $sformatf(
                           "link %0d receiver full before its hits stopped", SilentLink));
          bw_report::check(newest_read < first_wait_slice, $sformatf(
                           "link %0d receiver full after the window reached slice %0d",
                           SilentLink, FirstId + first_wait_slice));
        end
      end

      // Silence the link for good once its hold has stopped its hits and its
      // last queued word has gone. Without a hold its hits stop at a fixed tick.
      if (!silence_on_hold || !after_gap || silenced) return;
      if (Truncate && env.clock.cycle >= jump_cycle + 15 * TruncateSilenceTicks)
        env.fe[SilentLink].quiet = 1;
      if (env.fe[SilentLink].busy() ||
          !(Truncate ? env.fe[SilentLink].quiet : env.fe[SilentLink].hits_held()))
        return;
      silence(env);
    endfunction

    function void silence(bw_env env);
      env.fe[SilentLink].silence(env.clock.now + 1);
      env.model.idles_dropped[SilentLink] = 0;
      silenced = 1;
      $display("[%0d] %s: link %0d silent for good from tick %0h, its last word in cycle %0d, age %0d cycles, dead from cycle %0d by its age and silence",
               env.clock.cycle, Name, SilentLink, env.clock.now + 1,
               env.model.last_word_cycle[SilentLink],
               env.model.link_age(SilentLink, env.clock.cycle), env.model.dead_from(SilentLink));
    endfunction
  endclass

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;
  dead_watch watch;

  // Read NEWEST_SLICE as a slice index of the run
  task automatic read_newest(output int index);
    bit [31:0] newest;
    env.rc.read(RegNewestSlice, newest);
    index = int'(newest - FirstId);
  endtask

  initial begin
    tb_param_set_t set;
    tb_time_t resume_tick;
    bit [31:0] dead;
    int newest;
    int newest_before;
    int newest_at_death;
    int first_wait_slice;
    int last_hit_slice;
    int unsigned polls;
    longint unsigned death_read_cycle;
    longint unsigned follow_until;
    bit death_seen;
    bit caught_up;
    int unsigned stale;
    int unsigned unplaced;
    int unsigned waiting_at_death;
    int unsigned silent_hits;
    int unsigned silent_placed;
    int unsigned silent_truncated;
    tb_link_stats_t stats;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    watch = new();
    watch.silence_on_hold = !SilenceInWindow;
    watch.count_entries = FillReceiver;
    env.add_hook(watch);
    adm.expect_hold = !Truncate;
    adm.start_hold_run(WatchdogCycles, LinkTimeout, .beats_per_15(15), .truncate(Truncate));

    // Default thresholds, 0.6 hits per tick 3 to 8 ticks behind, and a hold
    // obeyed 40 to 80 ticks after it rises with the held hits lost
    set = adm.hold_set(SliceTicks, Window, Truncate);
    set.uplinks = Uplinks;
    adm.hold_traffic(30.0, 20.0, 1, 3, 8);
    foreach (env.fe[l]) begin
      env.fe[l].hold_reaction = 80;
      env.fe[l].hold_reaction_min = 40;
      env.fe[l].hold_by_last_word = 1;
    end

    // The silent link lags the others, at 0.85 hits per tick and stopping its
    // hits within 40 to 60 ticks, or at the full word rate with its hold
    // obeyed at the last of 80 ticks
    env.fe[SilentLink].latency = SilentLag;
    if (SilentFullRate) begin
      env.fe[SilentLink].full_rate = 1;
      env.fe[SilentLink].jitter = 0;
      env.fe[SilentLink].gap_chance = 0.0;
      env.fe[SilentLink].hold_worst_case = 1;
      if (FillReceiver) env.fe[SilentLink].idle_interval = 1;
    end else begin
      env.fe[SilentLink].source = new(34.0, 1.0, 6.0, 1.0, 1);
      env.fe[SilentLink].hold_reaction = SilentReaction;
    end
    $display(
        "[%0d] %s: %s, %0d-tick slices, window %0d, %0d uplinks, LINK_TIMEOUT %0d, link %0d %0d ticks behind %s, silent %s",
        env.clock.cycle, Name, Truncate ? "TRUNCATE" : "HOLD", SliceTicks, Window, Uplinks,
        LinkTimeout, SilentLink, SilentLag,
        SilentFullRate ? "at the full word rate" : "at 0.85 hits per tick",
        SilenceInWindow ? "as the window nears its first item after the jump" :
                          "once its hits stop");
    env.start_run(set, StartTime, FirstId);
    adm.run_ticks(RunTicks, RunTicks);

    // Send idles only, so the records ahead of the catch-up are short
    foreach (env.fe[l]) env.fe[l].quiet = 1;
    adm.run_ticks(IdleOnlyTicks, IdleOnlyTicks);
    read_newest(newest_before);

    // Move the front ends and local time on while every front end pauses
    foreach (env.fe[l]) begin
      env.fe[l].pause_until = env.clock.cycle + 6;
      env.fe[l].quiet = 0;
    end
    env.jump_time(JumpTicks);
    resume_tick = env.clock.now;
    watch.jump_cycle = env.clock.cycle;
    watch.after_gap = 1;
    first_wait_slice = env.model.slice_of(resume_tick - SilentLag);
    watch.first_wait_slice = first_wait_slice;
    $display("[%0d] %s: links go on from tick %0h, %0d slices past newest slice %0d",
             env.clock.cycle, Name, resume_tick,
             int'((resume_tick - env.model.slice_start(newest_before)) / SliceTicks),
             FirstId + newest_before);

    // Follow DEAD_LINKS and NEWEST_SLICE, in that order, until the window has
    // caught up and the silent link is dead. NEWEST_SLICE never falls, so a
    // slice read after DEAD_LINKS bounds the newest open slice at its read.
    follow_until = env.clock.cycle + 15 * longint'(FollowTicks);
    death_seen = 0;
    caught_up = 0;
    polls = 0;
    do begin
      env.rc.read(RegDeadLinks, dead);
      read_newest(newest);
      watch.newest_read = newest;
      if (dead[23:0] != 0 && !death_seen) begin
        death_seen = 1;
        death_read_cycle = env.rc.done_cycle;
        newest_at_death = newest;
        $display("[%0d] %s: DEAD_LINKS %06h with newest slice at most %0d", env.clock.cycle,
                 Name, dead[23:0], FirstId + newest);
      end
      bw_report::check((dead[23:0] & ~SilentMask) == 0, $sformatf(
                       "DEAD_LINKS %06h names a link other than %0d", dead[23:0], SilentLink));

      // Silence the link as the window comes near its first item after the
      // jump. A later idle could find room in the receiver once the router
      // takes the link's items again, and the count of entries would no longer
      // tell which idles were dropped.
      if (SilenceInWindow && !watch.silenced && newest + int'(SilenceLead) >= first_wait_slice)
      begin
        watch.silence(env);
        if (FillReceiver)
          bw_report::check(env.model.link_age(SilentLink, env.clock.cycle) >= LinkTimeout,
                           $sformatf("link %0d age %0d cycles, below LINK_TIMEOUT at its silence",
                                     SilentLink, env.model.link_age(SilentLink, env.clock.cycle)));
      end
      if (!caught_up && env.model.slice_start(newest + 1) > resume_tick) begin
        caught_up = 1;
        $display("[%0d] %s: window caught up, newest slice %0d", env.clock.cycle, Name,
                 FirstId + newest);
      end
      polls++;
      if (polls % 32 == 0) adm.poll_status();
    end while (!(caught_up && death_seen) && env.clock.cycle < follow_until);
    bw_report::check(caught_up, $sformatf("newest slice %0d has not caught up with the links",
                                          FirstId + newest));
    bw_report::check(death_seen && watch.silenced, $sformatf(
                     "link %0d %s not declared dead %0d ticks after the jump", SilentLink,
                     watch.silenced ? "silent and" : "never silenced and", FollowTicks));

    // Run on past the death until the window holds the live links' current
    // ticks, so that no slice the links have passed is left for the stop
    follow_until = env.clock.cycle + 15 * longint'(FollowTicks);
    do begin
      adm.run_ticks(50, 50);
      read_newest(newest);
    end while (env.model.slice_start(newest + 1) + 64 <= env.clock.now &&
               env.clock.cycle < follow_until);
    $display("[%0d] %s: newest slice %0d at tick %0h", env.clock.cycle, Name, FirstId + newest,
             env.clock.now);
    bw_report::check(env.model.slice_start(newest + 1) + 64 > env.clock.now, $sformatf(
                     "newest slice %0d is more than 64 ticks behind the links", FirstId + newest));
    env.check_dead_links(SilentMask);
    $display("[%0d] %s: links held after the gap %06h, largest lag of a newest time %0d cycles (link %0d)",
             env.clock.cycle, Name, watch.held_after_gap, watch.largest_lag,
             watch.largest_lag_link);
    if (!Truncate)
      bw_report::check(watch.held_after_gap == AllLinks, $sformatf(
                       "links %06h never held while the window caught up",
                       AllLinks & ~watch.held_after_gap));

    // LINK_TIMEOUT keeps to its limit for every lag in the run
    bw_report::check(watch.largest_lag + SilenceLimit <= LinkTimeout, $sformatf(
                     "a newest time lagged by %0d cycles, above what LINK_TIMEOUT %0d allows",
                     watch.largest_lag, LinkTimeout));

    // Stop, drain and account for every hit
    adm.drain_hold_run();
    adm.check_hold_run(.judge(0), .truncate(Truncate));

    // Every hit the silent link delivered is placed, or under TRUNCATE
    // dropped in a flagged slice
    last_hit_slice = -1;
    foreach (env.model.hits[i]) begin
      tb_hit_t hit;
      hit = env.model.hits[i];
      if (hit.generation != env.model.generation || hit.slice_index < 0) continue;
      if (hit.link == SilentLink) begin
        silent_hits++;
        if (hit.slice_index > last_hit_slice) last_hit_slice = hit.slice_index;
        if (hit.found) silent_placed++;
        else if (env.model.run.truncated.exists(hit.slice_index)) silent_truncated++;
        if (death_seen && hit.slice_index > newest_at_death &&
            !(Truncate && env.model.run.truncated.exists(hit.slice_index)))
          waiting_at_death++;
      end
      if (hit.link != SilentLink || hit.found ||
          (Truncate && env.model.run.truncated.exists(hit.slice_index)))
        continue;
      unplaced++;
      if (unplaced <= 10)
        bw_report::error($sformatf("link %0d hit at %0h of slice %0d was neither placed nor truncated",
                                   hit.link, hit.tick_time, FirstId + hit.slice_index));
    end
    $display("[%0d] %s: link %0d delivered %0d hits of the run up to slice %0d, %0d placed, %0d truncated, %0d beyond the newest slice read after DEAD_LINKS named it",
             env.clock.cycle, Name, SilentLink, silent_hits, FirstId + last_hit_slice,
             silent_placed, silent_truncated, waiting_at_death);
    bw_report::check(unplaced == 0, $sformatf("%0d hits lost", unplaced));

    // The link was declared dead only once its hits had left their receiver.
    // Under TRUNCATE a hit of a flagged slice may have been dropped before.
    bw_report::check(waiting_at_death == 0, $sformatf(
                     "link %0d declared dead by cycle %0d while %0d of its hits waited beyond the newest open slice %0d",
                     SilentLink, death_read_cycle, waiting_at_death, FirstId + newest_at_death));

    // No hit of the silent link counted STALE, OVERFLOWS for idles only, one timeout
    stale = 0;
    for (int l = 0; l < 24; l++) begin
      env.rc.read_link_stats(l, stats);
      if (l != SilentLink) stale += stats.stale;
      bw_report::check(stats.overflows <= adm.idle_words[l], $sformatf(
                       "link %0d: OVERFLOWS %0d with %0d idles sent", l, stats.overflows,
                       adm.idle_words[l]));
      if (l == SilentLink) begin
        $display("[%0d] %s: link %0d: PLACED %0d, STALE %0d, TRUNCATED %0d, PRERUN %0d of %0d hits, TIMEOUTS %0d",
                 env.clock.cycle, Name, l, stats.placed, stats.stale, stats.truncated,
                 stats.prerun, stats.hits, stats.timeouts);
        bw_report::check(stats.stale == 0, $sformatf("link %0d: %0d hits counted STALE", l,
                                                     stats.stale));
        bw_report::check(stats.timeouts == 1, $sformatf("link %0d: SNAP_TIMEOUTS %0d, expected 1",
                                                        l, stats.timeouts));
      end
    end
    $display("[%0d] %s: STALE %0d on the other links, as the model allows", env.clock.cycle,
             Name, stale);
    env.finish();
  end
endmodule

// A link 30 ticks behind falls silent once its hold takes effect, while the
// window catches up about 560 empty slices after a TIME message
module tb_top_hold_dead_catchup;
  bw_hold_dead_catchup_test #(.Name("tb_top_hold_dead_catchup")) test ();
endmodule

module tb_top_truncate_dead_catchup;
  bw_hold_dead_catchup_test #(
      .Name("tb_top_truncate_dead_catchup"),
      .Truncate(1'b1)
  ) test ();
endmodule

// A link at the full word rate fills its receiver with hits and then with
// an idle every tick while it waits, so that its later idles are dropped and
// its age passes LINK_TIMEOUT. It falls silent as the window comes within 170
// slices of its first item, about 800 cycles before its receiver starts to
// drain behind every other link's, so the silence limit ends early in that
// drain.
module tb_top_hold_drain_silent;
  bw_hold_dead_catchup_test #(
      .Name("tb_top_hold_drain_silent"),
      .SilentLag(8),
      .SilentFullRate(1'b1),
      .SilenceInWindow(1'b1),
      .FillReceiver(1'b1),
      .SilenceLead(170),
      .JumpTicks(18_000)
  ) test ();
endmodule
