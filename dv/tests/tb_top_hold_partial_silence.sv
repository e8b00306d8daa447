// Most links silent under HOLD while four keep the window moving

`timescale 1ps / 1ps

module tb_top_hold_partial_silence;
  import bw_tb_pkg::*;

  localparam string Name = "tb_top_hold_partial_silence";
  localparam int unsigned SliceTicks = 64;
  localparam int unsigned Window = 4;
  localparam bit [23:0] SilentLinks = 24'h0F_FFFF;
  localparam int unsigned DeadSlices = 40;
  localparam int unsigned ResumedTicks = 2000;
  localparam bit [31:0] FirstId = 32'd7000;
  localparam tb_time_t StartTime = 48'h0000_1600_0000;

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;

  // Count records of slices that closed while the silent links were dead
  function automatic int unsigned records_with_dead(bit [23:0] links);
    int unsigned count;
    foreach (adm.records[i])
    if (adm.records[i].well_formed && (adm.records[i].dead_links & links) == links) count++;
    return count;
  endfunction

  initial begin
    tb_param_set_t set;
    tb_link_stats_t stats;
    bit [31:0] newest_dead;
    bit [31:0] newest_resumed;
    bit [31:0] newest_after;
    tb_time_t resumed_at;
    int unsigned dead_records;
    int unsigned resumed_hits;
    int unsigned resumed_placed;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    adm.start_hold_run(400_000, bw_adm_monitor::HoldLinkTimeout);

    // HOLD, 0.6 hits per tick on every link, 3 to 8 ticks behind
    set = adm.hold_set(SliceTicks, Window);
    adm.hold_traffic();
    env.start_run(set, StartTime, FirstId);
    adm.run_ticks(20 * SliceTicks, 100);

    // Silence links 0 to 19 and wait until all of them are dead
    adm.silence_until_dead(SilentLinks, 50, newest_dead);

    // The four live links keep closing slices by watermark
    adm.run_ticks(DeadSlices * SliceTicks, 100);
    env.rc.read(RegNewestSlice, newest_resumed);
    $display("[%0d] %s: newest slice %0d when every silent link was dead, %0d now",
             env.clock.cycle, Name, newest_dead, newest_resumed);
    bw_report::check(int'(newest_resumed - newest_dead) >= int'(DeadSlices) - 2, $sformatf(
                     "window moved only from %0d to %0d with four live links", newest_dead,
                     newest_resumed));
    env.check_dead_links(SilentLinks);

    // Resume links 0 to 19
    resumed_at = env.clock.now;
    foreach (env.fe[l]) if (SilentLinks[l]) env.fe[l].resume(resumed_at);
    $display("[%0d] %s: links %06h resume at tick %0h", env.clock.cycle, Name, SilentLinks,
             resumed_at);
    adm.run_ticks(ResumedTicks, 100);
    adm.check_caught_up(newest_after);

    // Every link is readmitted at the first close after it sent again
    env.check_dead_links(24'h00_0000);

    // Stop, drain and account for every hit
    adm.drain_hold_run();
    adm.check_hold_run();

    // Slices closed while the links were dead name them in T5
    dead_records = records_with_dead(SilentLinks);
    $display("[%0d] %s: %0d records name every silent link dead at close", env.clock.cycle, Name,
             dead_records);
    bw_report::check(dead_records >= DeadSlices - 2, $sformatf(
                     "only %0d records name links %06h dead at close", dead_records,
                     SilentLinks));

    // Every hit of the resumed links from their first slice after readmission on is placed
    foreach (env.model.hits[i]) begin
      tb_hit_t hit;
      hit = env.model.hits[i];
      if (hit.generation != env.model.generation || !SilentLinks[hit.link]) continue;
      if (hit.tick_time < resumed_at + 2 * SliceTicks) continue;
      resumed_hits++;
      if (hit.found) resumed_placed++;
    end
    env.rc.read_link_stats(0, stats);
    $display("[%0d] %s: resumed links sent %0d hits from two slices after the resume, %0d placed; link 0 SNAP placed %0d stale %0d timeouts %0d",
             env.clock.cycle, Name, resumed_hits, resumed_placed, stats.placed, stats.stale,
             stats.timeouts);
    bw_report::check(resumed_hits > 1000, $sformatf(
                     "only %0d hits of the resumed links", resumed_hits));
    bw_report::check(resumed_placed == resumed_hits, $sformatf(
                     "%0d of %0d hits of the resumed links are missing",
                     resumed_hits - resumed_placed, resumed_hits));
    env.finish();
  end
endmodule
