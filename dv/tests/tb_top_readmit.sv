// A link added back by a commit while the window lags behind it

`timescale 1ps / 1ps

module bw_readmit_test #(
    parameter string Name = "tb_top_readmit_hold",
    parameter bit Policy = 1'b0
);
  import bw_tb_pkg::*;

  localparam bit Hold = 1'b0;
  localparam int unsigned AddedLink = 9;
  localparam int unsigned SliceTicks = 64;
  localparam bit [31:0] FirstId = 32'd3000;
  localparam tb_time_t StartTime = 48'h0000_0B00_0000;

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;

  initial begin
    tb_param_set_t set;
    tb_link_stats_t stats;
    bit accepted;
    int unsigned reason;
    bit [31:0] target;
    bit [31:0] newest;
    int unsigned old_epoch_hits;
    int unsigned new_epoch_hits;
    longint unsigned commit_start;
    longint unsigned commit_cycles;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    env.watchdog_cycles = 2_000_000;

    // The environment's hold check takes the masks of the open and next slices only, while a
    // link of a commit armed for a later slice is held too
    env.check_hold = 0;
    env.scoreboard.allow_truncation = (Policy != Hold);
    env.allow_overflows = 1;
    adm.expect_no_truncation = (Policy == Hold);
    adm.expect_no_forced_close = (Policy == Hold);
    adm.expect_overload = 1;
    adm.expect_hold = (Policy == Hold);
    env.start();
    adm.start();

    // Full load on every link, with the added link left out of the first epoch
    set = tb_default_set();
    set.policy = Policy;
    set.slice_ticks = SliceTicks;
    set.window = 4;
    set.link_mask = 24'hFF_FFFF & ~(24'h1 << AddedLink);
    env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
    env.set_skew(8, 1);
    foreach (env.fe[l]) begin
      env.fe[l].full_rate   = 1;
      env.fe[l].burst_words = 40;
    end
    env.start_run(set, StartTime, FirstId);
    adm.run_ticks(10 * SliceTicks, 200);

    // Stop every uplink, so the window falls behind the links
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 1;
    $display("[%0d] %s: every uplink in XOFF", env.clock.cycle, Name);
    adm.run_ticks(3000, 200);

    // Add the link back from a slice 12 slices ahead of the links, far beyond the window
    env.rc.read(RegNewestSlice, newest);
    target = FirstId + 32'((env.clock.now - StartTime) / SliceTicks) + 32'd12;
    $display("[%0d] %s: newest open slice %0d, links at slice %0d, commit for slice %0d",
             env.clock.cycle, Name, newest, target - 12, target);
    bw_report::check(target > newest + 20, $sformatf(
                     "window at slice %0d does not lag behind target %0d", newest, target));
    set.link_mask = 24'hFF_FFFF;
    env.rc.stage_set(set);
    commit_start = env.clock.cycle;
    env.rc.commit_at_slice(target, accepted, reason);
    commit_cycles = env.clock.cycle - commit_start;
    bw_report::check(accepted, $sformatf("commit refused with reason %0d", reason));

    // Keep the window behind the target until the link has long passed it
    adm.run_ticks(2500, 200);
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
    $display("[%0d] %s: XOFF released", env.clock.cycle, Name);
    adm.run_ticks(60 * SliceTicks, 200);

    // Stop, drain and account for every hit
    // The monitor learns of the commit only when its status read returns, while the block holds
    // the added link from the arm on. Allow that many cycles of hold outside its masks.
    $display("[%0d] %s: hold outside the known masks for %0d cycles, commit took %0d",
             env.clock.cycle, Name, adm.hold_outside_mask, commit_cycles);
    bw_report::check(adm.hold_outside_mask <= commit_cycles, $sformatf(
                     "hold outside the masks for %0d cycles, more than the %0d of the commit",
                     adm.hold_outside_mask,
                     commit_cycles
                     ));
    adm.hold_outside_mask = 0;

    adm.poll_status();
    env.quiesce_links();
    env.rc.run_stop();
    env.rc.wait_drained(8000);
    env.check_run_complete();
    env.check_counters();
    adm.check_final();
    adm.check_accounted(0, 1);
    if (Policy != Hold) adm.check_truncated_runs();

    // Only the added link's hits of first-epoch slices may be masked. Those that arrive after
    // their slice closed are stale.
    foreach (env.model.hits[i]) begin
      tb_hit_t hit;
      hit = env.model.hits[i];
      if (hit.generation != env.model.generation || hit.link != AddedLink || hit.slice_index < 0)
        continue;
      if (env.model.in_mask(hit.slice_index, AddedLink)) new_epoch_hits++;
      else old_epoch_hits++;
    end
    env.rc.read_link_stats(AddedLink, stats);
    $display(
        "[%0d] %s: link %0d sent %0d hits of first-epoch and %0d of later slices, masked %0d placed %0d truncated %0d stale %0d",
        env.clock.cycle, Name, AddedLink, old_epoch_hits, new_epoch_hits, stats.masked,
        stats.placed, stats.truncated, stats.stale);
    bw_report::check(new_epoch_hits > 1000, $sformatf(
                     "only %0d hits of the added link in later slices", new_epoch_hits));
    bw_report::check(stats.masked <= old_epoch_hits, $sformatf(
                     "link %0d SNAP_MASKED %0d, above its %0d hits of first-epoch slices",
                     AddedLink,
                     stats.masked,
                     old_epoch_hits
                     ));
    env.finish();
  end
endmodule

module tb_top_readmit_hold;
  bw_readmit_test #(
      .Name  ("tb_top_readmit_hold"),
      .Policy(1'b0)
  ) test ();
endmodule

module tb_top_readmit_truncate;
  bw_readmit_test #(
      .Name  ("tb_top_readmit_truncate"),
      .Policy(1'b1)
  ) test ();
endmodule
