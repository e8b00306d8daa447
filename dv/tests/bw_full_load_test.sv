// Full-load target run, shared by the long and the short tests

`timescale 1ps / 1ps

module bw_full_load_test
  import bw_tb_pkg::*;
#(
    parameter string Name = "tb_top_full_load",
    parameter int unsigned Slices = 300,
    parameter bw_silence_e Silence = SILENCE_NONE,
    parameter int unsigned SilentLink = 23,
    parameter int unsigned LinkTimeout = 120_000,
    parameter int unsigned MaxLag = 1600,
    parameter int unsigned LaggingMinLag = 1200
);

  // Cycles per serializer beat (3.75), times four
  localparam int unsigned BeatCyclesTimes4 = 15;

  // Cycles allowed from a close to the first beat of the blocks it releases:
  // the flush, the chain's last writes and the lane's reads
  localparam int unsigned BoundSlackCycles = 200;

  // Allowance on a whole emission time, whose 30 cycles a page leave out the
  // control, pad, header and trailer beats
  localparam int unsigned EmissionSlackPercent = 5;

  bw_tb_harness harness ();

  bw_env env;
  tb_param_set_t set;
  tb_time_t start_time;
  tb_time_t silence_tick;

  // Latency clause of a slice: every link live, waiting for the silent link, or
  // closed by the live links after the silent link had died
  typedef enum int {
    CLAUSE_LIVE,
    CLAUSE_WAITING,
    CLAUSE_AFTER_DEATH
  } clause_e;

  // Sort slice k by whether the silent link had passed its end and whether the
  // close came later than the link's death
  function automatic clause_e clause_of(int k);
    bw_run_info run;
    run = env.model.run;
    if (Silence == SILENCE_NONE) return CLAUSE_LIVE;
    if (run.link_passed_any[SilentLink] && run.link_time[SilentLink] >= env.model.slice_end(k))
      return CLAUSE_LIVE;
    if (env.model.timeouts[SilentLink] != 0 &&
        run.death_cycle[SilentLink] + env.model.tracker_latency_cycles < run.close_cycle[k])
      return CLAUSE_AFTER_DEATH;
    return CLAUSE_WAITING;
  endfunction

  // Pages the model's hits fill in slice k, one chain per link
  function automatic int unsigned slice_pages(int k);
    int unsigned hits[24];
    int unsigned pages;
    if (!env.model.slice_hits.exists(k)) return 0;
    for (int j = 0; j < env.model.slice_hits[k].size(); j++)
      hits[env.model.hits[env.model.slice_hits[k][j]].link]++;
    pages = 0;
    foreach (hits[l]) pages += (hits[l] + 15) / 16;
    return pages;
  endfunction

  // Place of slice k among the waiting slices that close in the same cycle
  function automatic int unsigned place_at_close(int k);
    int unsigned place;
    bw_run_info run;
    run = env.model.run;
    place = 0;
    for (int j = k - 1; j >= 0 && run.close_cycle.exists(j); j--)
    if (run.close_cycle[j] == run.close_cycle[k] && clause_of(j) == CLAUSE_WAITING) place++;
    return place;
  endfunction

  // Cycle by which the specification's silent-link bound lets the record of slice k
  // end. The slice closes at the silent link's death or at the window-depth close.
  // A record started before the close ends at the later of one block and the trailer
  // after the close and its own first beat plus its whole emission time of 30 cycles
  // a page. Up to one waiting slice per uplink closing in the same cycle is under way
  // early, and each further group needs one more emission time after the close.
  function automatic longint unsigned silent_bound_cycle(int k);
    bw_run_info run;
    longint unsigned close_allowance;
    longint unsigned after_close;
    longint unsigned emission;
    longint unsigned from_start;
    int unsigned rounds;
    run = env.model.run;
    close_allowance = (run.close_reason[k] == CLOSE_WATERMARK) ?
        env.model.tracker_latency_cycles : env.model.depth_close_allowance_cycles;
    after_close = (longint'(run.record_largest_block[k] + TbTrailerItems / 2) * BeatCyclesTimes4 +
                   3) / 4 + BoundSlackCycles;
    emission = 30 * slice_pages(k) * (100 + EmissionSlackPercent) / 100;
    if (run.record_early[k]) begin
      from_start = run.record_first[k] + emission + BoundSlackCycles;
      after_close += run.close_cycle[k] + close_allowance;
      return (from_start > after_close) ? from_start : after_close;
    end
    rounds = place_at_close(k) / env.model.set_of(k).uplinks;
    return run.close_cycle[k] + close_allowance + after_close + longint'(rounds) * emission;
  endfunction

  initial begin
    bit [31:0] peak;
    bit [31:0] worst_register;
    bit [31:0] value;
    int unsigned live_limit;
    int unsigned silent_limit;
    int unsigned live_over;
    int unsigned silent_over;
    int unsigned bound_over;
    int unsigned live_slices;
    int unsigned silent_slices;
    int unsigned waiting_slices;
    int unsigned after_death_slices;
    int unsigned after_death_over;
    longint live_worst;
    longint silent_worst;
    int live_worst_slice;
    int silent_worst_slice;
    longint bound_margin;
    int bound_margin_slice;
    real mean_latency;
    real hit_rate;
    real word_rate;
    real hits_per_cycle;
    longint unsigned hits_before;
    longint unsigned hits_during;
    longint unsigned cycle_before;
    int unsigned slices_measured;
    longint unsigned words_before;
    longint unsigned words_during;
    real live_links;
    longint unsigned hist_total;
    tb_time_t hist_start;
    tb_time_t hist_end;
    bw_run_info run;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 64'(Slices + 40) * 256 * 15 + 200_000;
    env.start();

    // Drive every link at one word per tick, with up to 40 us of skew
    set = tb_default_set();
    env.set_traffic(Silence == SILENCE_FROM_START ? ~(24'(1) << SilentLink) : 24'hFF_FFFF, 34.0,
                    1.0, 6.0, 1.0);
    env.set_skew(MaxLag, 4);
    foreach (env.fe[l]) begin
      env.fe[l].full_rate = 1;
      env.fe[l].burst_words = 40;
    end

    // Put the silent link at the largest lag and keep every other link behind as well
    if (Silence == SILENCE_LAGGING)
      foreach (env.fe[l]) env.fe[l].latency = (l == SilentLink) ? MaxLag : tb_range(
          LaggingMinLag, MaxLag);
    if (Silence != SILENCE_NONE)
      $display("[%0d] %s: link %0d lags %0d ticks, the least lag of the others is %0d ticks",
               env.clock.cycle, Name, SilentLink, env.fe[SilentLink].latency, least_lag());
    env.scoreboard.check_latency = Silence == SILENCE_NONE;
    env.rc.set_link_timeout(LinkTimeout);
    start_time = 48'h0000_1000_0000;

    // Silence the link half way through the run, at a drawn tick or at a slice's last tick
    if (Silence inside {SILENCE_MID_RUN, SILENCE_LAGGING}) begin
      silence_tick = start_time + tb_time_t'(Slices / 2) * set.slice_ticks +
          tb_range(0, set.slice_ticks - 1) + env.fe[SilentLink].latency;
      env.fe[SilentLink].silence(silence_tick);
    end
    if (Silence == SILENCE_AT_SLICE_END) begin
      silence_tick = start_time + tb_time_t'(Slices / 2) * set.slice_ticks +
          env.fe[SilentLink].latency;
      env.fe[SilentLink].silence(silence_tick);
    end
    if (Silence != SILENCE_NONE && Silence != SILENCE_FROM_START)
      $display("[%0d] %s: link %0d falls silent at local tick %0h, its own tick %0h",
               env.clock.cycle, Name, SilentLink, silence_tick,
               silence_tick - env.fe[SilentLink].latency);

    env.start_run(set, start_time, 32'd0);
    env.rc.write(RegPagesPeak, 32'h0);
    env.rc.write(RegWorstLatency, 32'h0);
    env.rc.write(RegHistClear, 32'h1);
    hist_start   = env.clock.now;

    // Stream the slices, then stop and drain
    words_before = env.words_sent;
    hits_before = env.model.hits.size();
    cycle_before = env.clock.cycle;
    env.wait_ticks(Slices * set.slice_ticks);
    words_during = env.words_sent - words_before;
    hits_during = env.model.hits.size() - hits_before;
    hits_per_cycle = real'(hits_during) / real'(env.clock.cycle - cycle_before);
    env.stop_and_check();
    env.rc.read(RegPagesPeak, peak);
    env.rc.read(RegWorstLatency, worst_register);
    run = env.model.run;

    // Check that the histogram covers the run and stays at or below the peak bin
    hist_total = 0;
    hist_end   = env.clock.now;
    for (int i = 0; i < 16; i++) begin
      env.rc.read(RegHist + 12'(4 * i), value);
      hist_total += value;
      if (i > peak[12:9])
        bw_report::check(value == 0, $sformatf("HIST[%0d] %0d above the peak bin", i, value));
    end
    bw_report::check(
        hist_total + 4 >= hist_end - hist_start && hist_total <= env.clock.now - hist_start + 4,
        $sformatf(
        "histogram holds %0d ticks, run took %0d to %0d",
        hist_total,
        hist_end - hist_start,
        env.clock.now - hist_start
        ));
    env.check_no_loss();

    // Sort each slice closed before the stop under its latency clause. A slice the
    // silent link had passed saw every link live.
    live_limit = (set.window + 4) * set.slice_ticks;
    silent_limit = LinkTimeout / 15 + set.slice_ticks;
    live_over = 0;
    silent_over = 0;
    bound_over = 0;
    live_slices = 0;
    silent_slices = 0;
    waiting_slices = 0;
    after_death_slices = 0;
    after_death_over = 0;
    live_worst = -1;
    silent_worst = -1;
    live_worst_slice = -1;
    silent_worst_slice = -1;
    bound_margin = longint'(1) << 62;
    bound_margin_slice = -1;
    mean_latency = 0;
    slices_measured = 0;
    foreach (run.record_latency[k]) begin
      longint latency;
      if (run.closed_by_stop.exists(k)) continue;
      latency = run.record_latency[k];
      slices_measured++;
      mean_latency += latency;
      if (clause_of(k) == CLAUSE_LIVE) begin
        live_slices++;
        if (latency > live_worst) begin
          live_worst = latency;
          live_worst_slice = k;
        end
        if (latency > live_limit) live_over++;
        continue;
      end
      silent_slices++;
      if (latency > silent_worst) begin
        silent_worst = latency;
        silent_worst_slice = k;
      end
      if (latency > silent_limit) silent_over++;
      if (clause_of(k) == CLAUSE_AFTER_DEATH) begin
        after_death_slices++;
        if (latency > silent_limit) after_death_over++;
        continue;
      end
      waiting_slices++;

      // Compare the record's last beat with the specification's silent-link bound
      begin
        longint margin;
        margin = longint'(silent_bound_cycle(k)) - longint'(run.record_last[k]);
        if (margin < bound_margin) begin
          bound_margin = margin;
          bound_margin_slice = k;
        end
        if (margin < 0) begin
          bound_over++;
          if (bound_over <= 5)
            $display(
                "[%0d] %s: slice %0d: last beat at cycle %0d, %0d cycles past the silent-link bound (close at %0d by %s, first beat %0d cycles from the close, %0d beats in %0d cycles, largest block %0d beats)",
                env.clock.cycle, Name, run.first_id + k, run.record_last[k], -margin,
                run.close_cycle[k], run.close_reason[k].name(),
                longint'(run.record_first[k]) - longint'(run.close_cycle[k]), run.record_beats[k],
                run.record_last[k] - run.record_first[k] + 1, run.record_largest_block[k]);
        end
      end
    end
    if (slices_measured != 0) mean_latency /= slices_measured;

    // Judge the clauses and the specification's silent-link bound
    bw_report::check(live_over == 0, $sformatf(
                     "%0d slices with every link live over %0d ticks", live_over, live_limit));
    bw_report::check(silent_over == 0, $sformatf(
                     "%0d slices with one link silent over %0d ticks", silent_over, silent_limit));
    bw_report::check(bound_over == 0, $sformatf(
                     "%0d slices over the silent-link bound", bound_over));

    // A slice waits for the silent link alone only when it dies after the slowest live
    // link passes the slice's end. At a timeout below the largest lag plus one period
    // the live links come later, so every slice it had not passed closes after it died.
    if (Silence != SILENCE_NONE)
      bw_report::check(silent_slices != 0, "no slice was judged with the link silent");
    if (Silence != SILENCE_NONE && Silence != SILENCE_FROM_START &&
        LinkTimeout / 15 > MaxLag + set.slice_ticks)
      bw_report::check(waiting_slices != 0, "no slice waited for the silent link");
    if (Silence != SILENCE_NONE) begin
      bw_report::check(env.scoreboard.early_records != 0, "no record was dispatched early");
    end
    bw_report::check(peak[13:0] < 6144, $sformatf(
                     "PAGES_PEAK %0d is not below 75%% (6144)", peak[13:0]));
    bw_report::check(slices_measured + open_at_stop() >= Slices, $sformatf(
                     "only %0d slices were closed before the stop", slices_measured));
    check_timeouts();
    bw_report::check(
        worst_register + 1 <= env.scoreboard.worst_latency + 2 &&
                     worst_register + 3 >= env.scoreboard.worst_latency,
        $sformatf(
        "WORST_LATENCY %0d ticks from the slice end, measured %0d from the final tick",
        worst_register,
        env.scoreboard.worst_latency
        ));

    // Report the figures
    live_links = (Silence == SILENCE_FROM_START) ? 23.0 : 24.0;
    hit_rate   = real'(env.model.hits.size()) / (live_links * Slices * set.slice_ticks);
    word_rate  = real'(words_during) / (live_links * Slices * set.slice_ticks);
    $display(
        "Full load: %0d slices of %0d ticks, %0d hits (%0.2f per link per tick, %0.2f words per link per tick), 0 lost",
        env.model.run.records, set.slice_ticks, env.model.hits.size(), hit_rate, word_rate);
    $display(
        "Full load: %0.3f hits per cycle against the requirements' 1.6 (one hit per link and tick), link timeout %0d cycles",
        hits_per_cycle, LinkTimeout);
    $display(
        "Full load: closed by watermark %0d, depth %0d, stop %0d, %0d records dispatched early (%0d closed by depth), worst record start %0d cycles after its slice could close",
        env.close_count(CLOSE_WATERMARK), env.close_count(CLOSE_DEPTH),
        env.close_count(CLOSE_STOP), env.scoreboard.early_records,
        env.scoreboard.early_closes.exists(CLOSE_DEPTH) ? env.scoreboard.early_closes[CLOSE_DEPTH] : 0,
        env.scoreboard.worst_close_delay);
    $display(
        "Full load: latency from the final tick over %0d slices closed before the stop: mean %0.0f ticks, WORST_LATENCY %0d",
        slices_measured, mean_latency, worst_register);
    $display(
        "Full load: every link live, %0d slices, worst %0d ticks (slice %0d), target window depth plus four periods = %0d, %0d over",
        live_slices, live_worst, live_worst_slice, live_limit, live_over);
    if (Silence != SILENCE_NONE) begin
      $display(
          "Full load: link %0d silent, %0d slices, worst %0d ticks (slice %0d), target link timeout plus one period = %0d, %0d over",
          SilentLink, silent_slices, silent_worst, silent_worst_slice, silent_limit, silent_over);
      if (waiting_slices != 0)
        $display(
            "Full load: %0d slices waited for link %0d, silent-link bound of the specification, least margin %0d cycles (slice %0d), %0d over, and %0d closed after it died",
            waiting_slices, SilentLink, bound_margin, bound_margin_slice, bound_over,
            after_death_slices);
      else
        $display("Full load: no slice waited for link %0d alone, and %0d closed after it died",
                 SilentLink, after_death_slices);
    end
    $display(
        "Full load result: %0d slices, peak %0d pages (%0.1f%%, target below 75%%), worst latency %0d ticks with every link live (target %0d), %0d ticks waiting for a silent link (target %0d), %0.3f hits per cycle, %0d errors",
        env.model.run.records, peak[13:0], 100.0 * peak[13:0] / 8192.0, live_worst, live_limit,
        silent_worst, silent_limit, hits_per_cycle, bw_report::errors);
    env.finish();
  end

  // Slices that may still be open at the stop: the window, and in the lagging
  // case the slices that every link still lags behind
  function automatic int unsigned open_at_stop();
    if (Silence != SILENCE_LAGGING) return set.window;
    return set.window + (LaggingMinLag + set.slice_ticks - 1) / set.slice_ticks;
  endfunction

  // Least lag of the links other than the silent one
  function automatic int unsigned least_lag();
    int unsigned least;
    least = MaxLag;
    foreach (env.fe[l]) if (l != SilentLink && env.fe[l].latency < least) least = env.fe[l].latency;
    return least;
  endfunction

  // The silent link dies once if the run outlasts its dead-link bound: its own time
  // at the silence plus the timeout, or its last word plus the silence limit. The
  // bound is estimated from the link's latency, so a margin covers its backlog.
  task automatic check_timeouts();
    bw_run_info run;
    longint unsigned due;
    longint unsigned after_last_word;
    longint unsigned margin;
    run = env.model.run;
    if (Silence == SILENCE_NONE) return;
    margin = 1500;
    if (Silence == SILENCE_FROM_START) due = run.start_cycle + LinkTimeout;
    else begin
      after_last_word = env.model.silence_limit_cycles;
      if (LinkTimeout > 15 * env.fe[SilentLink].latency + after_last_word)
        after_last_word = LinkTimeout - 15 * env.fe[SilentLink].latency;
      due = env.model.last_word_cycle[SilentLink] + after_last_word;
    end
    if (run.stop_cycle > due + margin)
      bw_report::check(env.model.timeouts[SilentLink] == 1, $sformatf(
                       "silent link %0d timed out %0d times, due once by cycle %0d",
                       SilentLink, env.model.timeouts[SilentLink], due));
    else if (run.stop_cycle + margin < due)
      bw_report::check(env.model.timeouts[SilentLink] == 0, $sformatf(
                       "silent link %0d timed out %0d times, not due before cycle %0d",
                       SilentLink, env.model.timeouts[SilentLink], due));
  endtask
endmodule

module tb_top_full_load;
  bw_full_load_test #(
      .Name  ("tb_top_full_load"),
      .Slices(300)
  ) test ();
endmodule

module tb_top_full_load_short;
  bw_full_load_test #(
      .Name  ("tb_top_full_load_short"),
      .Slices(30)
  ) test ();
endmodule

module tb_top_full_load_silent;
  bw_full_load_test #(
      .Name   ("tb_top_full_load_silent"),
      .Slices (300),
      .Silence(bw_tb_pkg::SILENCE_FROM_START)
  ) test ();
endmodule

module tb_top_full_load_silent_short;
  bw_full_load_test #(
      .Name   ("tb_top_full_load_silent_short"),
      .Slices (30),
      .Silence(bw_tb_pkg::SILENCE_FROM_START)
  ) test ();
endmodule

module tb_top_full_load_t26k;
  bw_full_load_test #(
      .Name       ("tb_top_full_load_t26k"),
      .Slices     (300),
      .LinkTimeout(26_524)
  ) test ();
endmodule

module tb_top_full_load_silent_t26k;
  bw_full_load_test #(
      .Name       ("tb_top_full_load_silent_t26k"),
      .Slices     (300),
      .Silence    (bw_tb_pkg::SILENCE_FROM_START),
      .LinkTimeout(26_524)
  ) test ();
endmodule

module tb_top_full_load_t26k_short;
  bw_full_load_test #(
      .Name       ("tb_top_full_load_t26k_short"),
      .Slices     (30),
      .LinkTimeout(26_524)
  ) test ();
endmodule

module tb_top_full_load_silent_t26k_short;
  bw_full_load_test #(
      .Name       ("tb_top_full_load_silent_t26k_short"),
      .Slices     (30),
      .Silence    (bw_tb_pkg::SILENCE_FROM_START),
      .LinkTimeout(26_524)
  ) test ();
endmodule

module tb_top_full_load_midrun;
  bw_full_load_test #(
      .Name   ("tb_top_full_load_midrun"),
      .Slices (300),
      .Silence(bw_tb_pkg::SILENCE_MID_RUN)
  ) test ();
endmodule

module tb_top_full_load_midrun_t26k;
  bw_full_load_test #(
      .Name       ("tb_top_full_load_midrun_t26k"),
      .Slices     (300),
      .Silence    (bw_tb_pkg::SILENCE_MID_RUN),
      .LinkTimeout(26_524)
  ) test ();
endmodule

module tb_top_full_load_midrun_short;
  bw_full_load_test #(
      .Name   ("tb_top_full_load_midrun_short"),
      .Slices (30),
      .Silence(bw_tb_pkg::SILENCE_MID_RUN)
  ) test ();
endmodule

module tb_top_full_load_midrun_t26k_short;
  bw_full_load_test #(
      .Name       ("tb_top_full_load_midrun_t26k_short"),
      .Slices     (30),
      .Silence    (bw_tb_pkg::SILENCE_MID_RUN),
      .LinkTimeout(26_524)
  ) test ();
endmodule

module tb_top_full_load_lagging;
  bw_full_load_test #(
      .Name   ("tb_top_full_load_lagging"),
      .Slices (300),
      .Silence(bw_tb_pkg::SILENCE_LAGGING)
  ) test ();
endmodule

module tb_top_full_load_lagging_t26k;
  bw_full_load_test #(
      .Name       ("tb_top_full_load_lagging_t26k"),
      .Slices     (300),
      .Silence    (bw_tb_pkg::SILENCE_LAGGING),
      .LinkTimeout(26_524)
  ) test ();
endmodule

module tb_top_full_load_lagging_short;
  bw_full_load_test #(
      .Name   ("tb_top_full_load_lagging_short"),
      .Slices (30),
      .Silence(bw_tb_pkg::SILENCE_LAGGING)
  ) test ();
endmodule

module tb_top_full_load_lagging_t26k_short;
  bw_full_load_test #(
      .Name       ("tb_top_full_load_lagging_t26k_short"),
      .Slices     (30),
      .Silence    (bw_tb_pkg::SILENCE_LAGGING),
      .LinkTimeout(26_524)
  ) test ();
endmodule

// Silence at a slice's last tick, of the link with no lag and of the last link
module tb_top_ct_silent_end_link0;
  bw_full_load_test #(
      .Name       ("tb_top_ct_silent_end_link0"),
      .Slices     (40),
      .Silence    (bw_tb_pkg::SILENCE_AT_SLICE_END),
      .SilentLink (0),
      .LinkTimeout(26_524)
  ) test ();
endmodule

module tb_top_ct_silent_end_link23;
  bw_full_load_test #(
      .Name       ("tb_top_ct_silent_end_link23"),
      .Slices     (40),
      .Silence    (bw_tb_pkg::SILENCE_AT_SLICE_END),
      .SilentLink (23),
      .LinkTimeout(26_524)
  ) test ();
endmodule
