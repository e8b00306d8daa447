// Full-load target run, shared by the long and the short test

`timescale 1ps / 1ps

module bw_full_load_test #(
    parameter string Name = "tb_top_full_load",
    parameter int unsigned Slices = 300,
    parameter bit SilentLink = 0,
    parameter int unsigned LinkTimeout = 120_000
);
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    tb_time_t start_time;
    bit [31:0] peak;
    bit [31:0] worst_register;
    bit [31:0] value;
    int unsigned limit;
    int unsigned over_limit;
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

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 64'(Slices + 40) * 256 * 15 + 200_000;
    env.start();

    // Drive every link at one word per tick, with up to 40 us of skew
    set = tb_default_set();
    env.set_traffic(SilentLink ? 24'h7F_FFFF : 24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
    env.set_skew(1600, 4);
    foreach (env.fe[l]) begin
      env.fe[l].full_rate = 1;
      env.fe[l].burst_words = 40;
    end
    env.scoreboard.check_latency = !SilentLink;
    env.rc.set_link_timeout(LinkTimeout);
    start_time = 48'h0000_1000_0000;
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

    // Check the occupancy target and the latency of every slice closed by depth
    limit = (set.window + 4) * set.slice_ticks;

    // Take the link timeout plus one period as the target with link 23 silent
    if (SilentLink) limit = LinkTimeout / 15 + set.slice_ticks;
    over_limit = 0;
    mean_latency = 0;
    slices_measured = 0;
    foreach (env.scoreboard.latencies[i]) begin
      if (env.model.run.closed_by_stop.exists(i)) continue;
      slices_measured++;
      mean_latency += env.scoreboard.latencies[i];
      if (env.scoreboard.latencies[i] > limit) over_limit++;
    end
    if (slices_measured != 0) mean_latency /= slices_measured;
    bw_report::check(over_limit == 0, $sformatf("%0d slices over the latency limit", over_limit));
    bw_report::check(peak[13:0] < 6144, $sformatf(
                     "PAGES_PEAK %0d is not below 75%% (6144)", peak[13:0]));
    bw_report::check(slices_measured + 8 >= Slices, $sformatf(
                     "only %0d slices were closed before the stop", slices_measured));
    if (SilentLink)
      bw_report::check(
          env.model.timeouts[23] == ((Slices * set.slice_ticks * 15 > LinkTimeout) ? 1 : 0),
          $sformatf("silent link 23 timed out %0d times", env.model.timeouts[23]));
    bw_report::check(
        worst_register <= env.scoreboard.worst_latency + 2 &&
                     worst_register + 2 >= env.scoreboard.worst_latency,
        $sformatf(
        "WORST_LATENCY %0d ticks, measured %0d", worst_register, env.scoreboard.worst_latency));
    live_links = SilentLink ? 23.0 : 24.0;
    hit_rate   = real'(env.model.hits.size()) / (live_links * Slices * set.slice_ticks);
    word_rate  = real'(words_during) / (live_links * Slices * set.slice_ticks);
    $display(
        "Full load: %0d slices of %0d ticks, %0d hits (%0.2f per link per tick, %0.2f words per link per tick), 0 lost",
        env.model.run.records, set.slice_ticks, env.model.hits.size(), hit_rate, word_rate);
    $display(
        "Full load: %0.3f hits per cycle against the requirements' 1.6 (one hit per link and tick), link timeout %0d cycles",
        hits_per_cycle, LinkTimeout);
    $display(
        "Full load: closed by watermark %0d, depth %0d, stop %0d, worst record start %0d cycles after its slice could close",
        env.close_count(CLOSE_WATERMARK), env.close_count(CLOSE_DEPTH),
        env.close_count(CLOSE_STOP), env.scoreboard.worst_close_delay);
    $display(
        "Full load: latency over %0d slices closed before the stop: mean %0.0f ticks, worst %0d ticks (slice %0d), WORST_LATENCY %0d, target %0d, %0d over",
        slices_measured, mean_latency, env.scoreboard.worst_latency,
        env.scoreboard.worst_latency_slice, worst_register, limit, over_limit);
    $display(
        "Full load result: %0d slices, peak %0d pages (%0.1f%%, target below 75%%), worst latency %0d ticks (target %0d, %s), %0.3f hits per cycle, %0d errors",
        env.model.run.records, peak[13:0], 100.0 * peak[13:0] / 8192.0,
        env.scoreboard.worst_latency, limit,
        SilentLink ? "link timeout plus one period" : "window depth plus four periods",
        hits_per_cycle, bw_report::errors);
    env.finish();
  end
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
      .Name("tb_top_full_load_silent"),
      .Slices(300),
      .SilentLink(1)
  ) test ();
endmodule

module tb_top_full_load_silent_short;
  bw_full_load_test #(
      .Name("tb_top_full_load_silent_short"),
      .Slices(30),
      .SilentLink(1)
  ) test ();
endmodule

module tb_top_full_load_t24k;
  bw_full_load_test #(
      .Name("tb_top_full_load_t24k"),
      .Slices(300),
      .LinkTimeout(24_000)
  ) test ();
endmodule

module tb_top_full_load_silent_t24k;
  bw_full_load_test #(
      .Name("tb_top_full_load_silent_t24k"),
      .Slices(300),
      .SilentLink(1),
      .LinkTimeout(24_000)
  ) test ();
endmodule

module tb_top_full_load_t24k_short;
  bw_full_load_test #(
      .Name("tb_top_full_load_t24k_short"),
      .Slices(30),
      .LinkTimeout(24_000)
  ) test ();
endmodule

module tb_top_full_load_silent_t24k_short;
  bw_full_load_test #(
      .Name("tb_top_full_load_silent_t24k_short"),
      .Slices(30),
      .SilentLink(1),
      .LinkTimeout(24_000)
  ) test ();
endmodule
