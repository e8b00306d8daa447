// A link added back by a commit while the window lags behind it

`timescale 1ps / 1ps

module bw_readmit_test #(
    parameter string Name = "tb_top_readmit_hold",
    parameter bit Policy = 1'b0
);
  import bw_tb_pkg::*;

  localparam bit Hold = 1'b0;
  localparam int unsigned AddedLink = 9;
  localparam int unsigned LagTicks = 150;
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
    longint unsigned released_cycle;
    int target_index;
    int unsigned reaction_hits;
    int unsigned reaction_placed;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    env.watchdog_cycles = 2_000_000;

    env.scoreboard.allow_truncation = (Policy != Hold);
    env.allow_overflows = 1;
    adm.expect_no_truncation = (Policy == Hold);
    adm.expect_no_forced_close = (Policy == Hold);
    adm.expect_overload = 1;
    adm.expect_hold = (Policy == Hold);
    env.start();
    adm.start();

    // Full load on every link, with the added link left out of the first epoch. It
    // runs 150 ticks ahead of the others and takes the full 80 ticks to obey hold.
    set = tb_default_set();
    set.policy = Policy;
    set.slice_ticks = SliceTicks;
    set.window = 4;
    set.link_mask = 24'hFF_FFFF & ~(24'h1 << AddedLink);
    env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
    foreach (env.fe[l]) begin
      env.fe[l].latency = (l == AddedLink) ? 0 : LagTicks;
      env.fe[l].jitter = 1;
      env.fe[l].full_rate = 1;
      env.fe[l].burst_words = 40;
    end
    env.fe[AddedLink].hold_worst_case = 1;
    env.start_run(set, StartTime, FirstId);
    adm.run_ticks(10 * SliceTicks, 200);

    // Stop every uplink, so the window falls behind the links
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 1;
    $display("[%0d] %s: every uplink in XOFF", env.clock.cycle, Name);
    adm.run_ticks(3000, 200);

    // Add the link back from the slice after its own, far beyond the window, just after it
    // crosses a slice boundary. The hits it sends before it obeys hold then reach the target
    // slice while the window lags behind, and must wait there rather than count as masked.
    set.link_mask = 24'hFF_FFFF;
    env.rc.stage_set(set);
    env.rc.read(RegNewestSlice, newest);
    while ((env.clock.now - StartTime) % SliceTicks != 16) env.wait_cycles(1);
    target = FirstId + 32'((env.clock.now - StartTime) / SliceTicks) + 32'd1;
    target_index = int'(target - FirstId);
    $display("[%0d] %s: newest open slice %0d, model at slice %0d, commit for slice %0d",
             env.clock.cycle, Name, newest, FirstId + env.model.run.newest, target);
    bw_report::check(target > newest + 20, $sformatf(
                     "window at slice %0d does not lag behind target %0d", newest, target));
    bw_report::check(target_index > env.model.run.newest, $sformatf(
                     "target %0d is not beyond the model's newest slice %0d", target,
                     FirstId + env.model.run.newest));
    env.rc.commit_at_slice(target, accepted, reason);
    bw_report::check(accepted, $sformatf("commit refused with reason %0d", reason));

    // Keep the window behind the target until the link has long passed it
    adm.run_ticks(2500, 200);
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
    released_cycle = env.clock.cycle;
    $display("[%0d] %s: XOFF released", env.clock.cycle, Name);
    adm.run_ticks(60 * SliceTicks, 200);

    // Stop, drain and account for every hit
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
      if (hit.slice_index >= target_index && hit.commit_cycle < released_cycle) begin
        reaction_hits++;
        if (hit.found) reaction_placed++;
      end
    end
    env.rc.read_link_stats(AddedLink, stats);
    $display(
        "[%0d] %s: link %0d sent %0d hits of first-epoch and %0d of later slices, masked %0d placed %0d truncated %0d stale %0d",
        env.clock.cycle, Name, AddedLink, old_epoch_hits, new_epoch_hits, stats.masked,
        stats.placed, stats.truncated, stats.stale);
    bw_report::check(new_epoch_hits > 1000, $sformatf(
                     "only %0d hits of the added link in later slices", new_epoch_hits));

    // Under HOLD the added link is held from the overload on, although it is in no mask then, so
    // it sends no hit of the target slice on during the stall
    $display("[%0d] %s: link %0d sent %0d hits of the target slice on during the stall, %0d placed",
             env.clock.cycle, Name, AddedLink, reaction_hits, reaction_placed);
    if (Policy == Hold) begin
      bw_report::check(reaction_hits == 0, $sformatf(
                       "%0d hits of the added link reached the target slice in the stall, although overload holds every link",
                       reaction_hits));
      bw_report::check(reaction_placed == reaction_hits, $sformatf(
                       "%0d of %0d hits of the added link sent in the stall are missing from their records",
                       reaction_hits - reaction_placed, reaction_hits));
    end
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
