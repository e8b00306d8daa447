// Page supply under bursts aligned across links

`timescale 1ps / 1ps

module tb_top_page_bursts;
  import bw_tb_pkg::*;

  localparam int unsigned SliceTicks = 64;

  // Every link makes a hit in the first ticks of each period of the detector's clock, so all
  // 24 links fill and start their pages in the same few cycles
  class bw_aligned_source extends bw_erw_source;
    bw_clock_state clock;
    int unsigned period;
    int unsigned burst;

    function new(bw_clock_state clock, int unsigned period, int unsigned burst);
      super.new(1.0, 1.0, 1.0, 1.0, 1);
      this.clock = clock;
      this.period = period;
      this.burst = burst;
    endfunction

    function bit step();
      return clock.now % period < burst;
    endfunction
  endclass

  bw_tb_harness harness ();

  bw_env env;

  task automatic aligned_bursts(int unsigned period, int unsigned burst);
    foreach (env.fe[l]) begin
      bw_aligned_source source;
      source = new(env.clock, period, burst);
      env.fe[l].source = source;
      env.fe[l].silent = 0;
      env.fe[l].latency = 0;
      env.fe[l].jitter = 0;
      env.fe[l].gap_chance = 0.0;
    end
    $display("[%0d] tb_top_page_bursts: %0d hits on every link in the first ticks of every %0d",
             env.clock.cycle, burst, period);
  endtask

  // PAGES_PEAK must cover the chains of the fullest slice, which all exist at once before
  // that slice is released
  task automatic check_peak(int first_hit);
    bit [31:0] peak;
    int unsigned hits[int][24];
    int unsigned largest;
    for (int i = first_hit; i < env.model.hits.size(); i++) begin
      tb_hit_t hit;
      hit = env.model.hits[i];
      if (hit.found) hits[hit.slice_index][hit.link]++;
    end
    largest = 0;
    foreach (hits[k]) begin
      int unsigned pages;
      pages = 0;
      foreach (hits[k][l]) pages += (hits[k][l] + 15) / 16;
      if (pages > largest) largest = pages;
    end
    env.rc.read(RegPagesPeak, peak);
    $display("[%0d] tb_top_page_bursts: PAGES_PEAK %0d, fullest slice %0d pages",
             env.clock.cycle, peak, largest);
    bw_report::check(largest > 24 && peak >= largest && peak <= 8192, $sformatf(
                     "PAGES_PEAK %0d with a slice of %0d pages", peak, largest));
  endtask

  // Stop in mid-traffic, drain, and check the records and the counters gained in the run
  task automatic stop_in_traffic(tb_link_stats_t baseline[24], int unsigned sent_before[24],
                                 int first_hit);
    bit [31:0] newest;
    env.rc.run_stop();
    env.rc.read(RegNewestSlice, newest);
    env.model.stopped_at_newest(int'(newest - env.model.run.first_id));
    env.rc.wait_drained();
    env.check_run_complete();
    env.quiesce_links();
    env.check_counter_gain(baseline, sent_before, first_hit);
  endtask

  initial begin
    tb_param_set_t set;
    tb_link_stats_t baseline[24];
    int unsigned sent_before[24];
    int first_hit;
    bit [31:0] value;

    env = new("tb_top_page_bursts", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 1_000_000;
    env.start();
    foreach (env.serializer[u]) env.serializer[u].stall_chance = 0.1;

    // First run: 16-hit bursts that straddle the slice boundaries at moving points
    set = tb_default_set();
    set.slice_ticks = SliceTicks;
    set.window = 4;
    aligned_bursts(48, 16);
    env.note_counters(baseline, sent_before, first_hit);
    env.start_run(set, 48'h0000_0001_0000, 32'd100);
    env.wait_ticks(40 * SliceTicks);
    env.quiesce_links();
    env.rc.run_stop();
    env.rc.wait_drained();
    env.check_run_complete();
    env.check_counters();
    env.check_pages_returned("after the first drain");
    check_peak(first_hit);

    // Set PAGES_PEAK to the pages in use
    env.rc.write(RegPagesPeak, 32'h0);
    env.rc.read(RegPagesPeak, value);
    bw_report::check(value == 16, $sformatf("PAGES_PEAK %0d after its write, expected 16", value));

    // Second run: 17-hit bursts, so every link ends one page and starts the next together.
    // The front ends wait until the pages have been read after START.
    aligned_bursts(40, 17);
    env.note_counters(baseline, sent_before, first_hit);
    foreach (env.fe[l]) env.fe[l].pause_until = env.clock.cycle + 3000;
    env.start_run(set, (env.clock.now + 48'h800) & ~48'h3F, 32'hFFFF_FFF0);
    env.check_pages_returned("after the second START");
    bw_report::check(env.clock.cycle < env.fe[0].pause_until,
                     "pages read after START only once the front ends had resumed");
    env.wait_ticks(40 * SliceTicks);
    stop_in_traffic(baseline, sent_before, first_hit);
    env.check_pages_returned("after a stop in traffic");
    check_peak(first_hit);

    // Third run at once on two uplinks, again stopped in traffic
    set.uplinks = 2;
    aligned_bursts(32, 16);
    env.note_counters(baseline, sent_before, first_hit);
    env.start_run(set, (env.clock.now + 48'h800) & ~48'h3F, 32'd7);
    env.wait_ticks(30 * SliceTicks);
    stop_in_traffic(baseline, sent_before, first_hit);
    env.check_pages_returned("after the third drain");
    check_peak(first_hit);
    env.finish();
  end
endmodule
