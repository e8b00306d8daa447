// Hold on a link outside the mask, then added back in a stall

`timescale 1ps / 1ps

module tb_top_hold_unmasked;
  import bw_tb_pkg::*;

  localparam string Name = "tb_top_hold_unmasked";
  localparam int unsigned OutsideLink = 13;
  localparam int unsigned LagTicks = 200;
  localparam int unsigned SliceTicks = 64;
  localparam int unsigned CommitOffset = 40;
  localparam bit [31:0] FirstId = 32'd5000;
  localparam tb_time_t StartTime = 48'h0000_0E00_0000;
  localparam bit [23:0] AllLinks = 24'hFF_FFFF;

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;

  // Hold as the pins showed it from the stall on
  bit watch_hold;
  bit rise_seen;
  longint unsigned rise_cycle;
  bit [23:0] rise_value;
  bit outside_fell;
  longint unsigned outside_fall_cycle;

  initial begin
    bit [23:0] last_hold;
    forever begin
      @(posedge harness.clk);
      if (watch_hold) begin
        if (!rise_seen && env.phy.hold != 0) begin
          rise_seen  = 1;
          rise_cycle = env.clock.cycle;
          rise_value = env.phy.hold;
        end
        if (rise_seen && !outside_fell && last_hold[OutsideLink] && !env.phy.hold[OutsideLink]) begin
          outside_fell = 1;
          outside_fall_cycle = env.clock.cycle;
        end
      end
      last_hold = env.phy.hold;
    end
  end

  initial begin
    tb_param_set_t set;
    tb_link_stats_t stats;
    bit accepted;
    int unsigned reason;
    bit [31:0] target;
    bit [31:0] newest;
    bit [31:0] status;
    bit [31:0] status_after;
    bit [31:0] links;
    int target_index;
    int unsigned stall_reads;
    int unsigned new_epoch_hits;
    int unsigned new_epoch_placed;
    longint unsigned released_cycle;
    longint unsigned clear_cycle;
    bit clear_seen;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    adm.expect_overload = 1;
    adm.expect_hold = 1;

    // Let idles overflow the receivers in the stall, though no hit may be lost,
    // and keep the serializers' own beat rate
    adm.start_hold_run(1_200_000, .beats_per_15(0));

    // Full load on every link, with one link left out of the mask. That link
    // runs 200 ticks ahead of the others and takes the full 80 ticks to obey hold.
    set = adm.hold_set(SliceTicks, 4);
    set.link_mask = AllLinks & ~(24'h1 << OutsideLink);
    env.set_traffic(AllLinks, 34.0, 1.0, 6.0, 1.0);
    foreach (env.fe[l]) begin
      env.fe[l].latency = (l == OutsideLink) ? 0 : LagTicks;
      env.fe[l].jitter = 1;
      env.fe[l].full_rate = 1;
      env.fe[l].burst_words = 40;
    end
    env.fe[OutsideLink].hold_worst_case = 1;
    env.start_run(set, StartTime, FirstId);
    adm.run_ticks(12 * SliceTicks, 200);
    bw_report::check(adm.hold_rises == 0, "fe_hold rose before the stall");

    // Stall every uplink in the middle of a record, so closed slices keep their pages
    env.xoff_mid_record();
    watch_hold = 1;
    adm.run_ticks(2400, 100);

    // Overload holds every link in the same cycle, the one outside the mask too
    bw_report::check(rise_seen, "fe_hold never rose in the stall");
    $display("[%0d] %s: fe_hold first rose to %06h in cycle %0d", env.clock.cycle, Name,
             rise_value, rise_cycle);
    bw_report::check(rise_value == AllLinks, $sformatf(
                     "fe_hold rose to %06h, expected every link with link %0d outside the mask",
                     rise_value,
                     OutsideLink
                     ));
    bw_report::check(
        !outside_fell, $sformatf(
        "fe_hold of link %0d fell in cycle %0d of the stall", OutsideLink, outside_fall_cycle));
    repeat (4) begin
      env.rc.read(bw_adm_reg::Status, status);
      env.rc.read(bw_adm_reg::HoldLinks, links);
      env.rc.read(bw_adm_reg::Status, status_after);
      if (status[16] && status_after[16]) begin
        stall_reads++;
        bw_report::check(links[23:0] == AllLinks, $sformatf(
                         "HOLD_LINKS %06h in overload during the stall", links[23:0]));
      end
    end
    bw_report::check(stall_reads != 0, "overload not read in the stall");

    // Add the link back from the slice after its own, 24 ticks before it crosses
    // into it. Held since the overload, it sends idles only, so no hit of it can
    // wait beyond the window and fill its receiver. The window deepens to 8 from
    // the target on, so the link's lead leaves the other links inside it.
    set.link_mask = AllLinks;
    set.window = 8;
    env.rc.stage_set(set);
    env.rc.read(RegNewestSlice, newest);
    while ((env.clock.now - StartTime) % SliceTicks != CommitOffset) env.wait_cycles(1);
    target = FirstId + 32'((env.clock.now - StartTime) / SliceTicks) + 32'd1;
    target_index = int'(target - FirstId);
    $display("[%0d] %s: newest open slice %0d, model at slice %0d, commit for slice %0d",
             env.clock.cycle, Name, newest, FirstId + env.model.run.newest, target);
    bw_report::check(target > newest + 8, $sformatf(
                     "window at slice %0d does not lag behind target %0d", newest, target));
    bw_report::check(target_index > env.model.run.newest, $sformatf(
                     "target %0d is not beyond the model's newest slice %0d",
                     target,
                     FirstId + env.model.run.newest
                     ));
    env.rc.commit_at_slice(target, accepted, reason);
    bw_report::check(accepted, $sformatf("commit refused with reason %0d", reason));

    // Keep the stall until the link has long passed the target, then release it
    adm.run_ticks(600, 100);
    bw_report::check(
        !outside_fell, $sformatf(
        "fe_hold of link %0d fell in cycle %0d of the stall", OutsideLink, outside_fall_cycle));
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
    released_cycle = env.clock.cycle;
    $display("[%0d] %s: XOFF released", env.clock.cycle, Name);

    // Overload clears once the window has caught up, and the hold of the added
    // link falls with it, or later while its receiver holds more than 12 entries
    clear_seen = 0;
    while (!clear_seen && env.clock.cycle < released_cycle + 200_000) begin
      env.rc.read(bw_adm_reg::Status, status);
      if (!status[16]) begin
        clear_seen  = 1;
        clear_cycle = env.clock.cycle;
      end
    end
    bw_report::check(clear_seen, "overload did not clear after the stall");
    $display("[%0d] %s: overload read clear %0d cycles after the release", env.clock.cycle, Name,
             clear_cycle - released_cycle);
    adm.run_ticks(60 * SliceTicks, 200);
    bw_report::check(outside_fell && outside_fall_cycle > released_cycle, $sformatf(
                     "fe_hold of link %0d did not fall after the stall", OutsideLink));
    if (outside_fell)
      $display(
          "[%0d] %s: fe_hold of link %0d fell %0d cycles after the release",
          env.clock.cycle,
          Name,
          OutsideLink,
          outside_fall_cycle - released_cycle
      );

    // Stop, drain and account for every hit
    adm.drain_hold_run();
    adm.check_hold_run(.judge(0), .frames_kept(0));

    // Every hit of the added link from the target slice on is in its record
    foreach (env.model.hits[i]) begin
      tb_hit_t hit;
      hit = env.model.hits[i];
      if (hit.generation != env.model.generation || hit.link != OutsideLink) continue;
      if (hit.slice_index < target_index) continue;
      new_epoch_hits++;
      if (hit.found) new_epoch_placed++;
    end
    env.rc.read_link_stats(OutsideLink, stats);
    $display(
        "[%0d] %s: link %0d sent %0d hits from slice %0d on, %0d placed; SNAP placed %0d masked %0d stale %0d overflows %0d",
        env.clock.cycle, Name, OutsideLink, new_epoch_hits, target, new_epoch_placed, stats.placed,
        stats.masked, stats.stale, stats.overflows);
    bw_report::check(
        new_epoch_hits > 1000, $sformatf(
        "only %0d hits of link %0d from the target slice on", new_epoch_hits, OutsideLink));
    bw_report::check(new_epoch_placed == new_epoch_hits, $sformatf(
                     "%0d of %0d hits of link %0d from the target slice on are missing",
                     new_epoch_hits - new_epoch_placed,
                     new_epoch_hits,
                     OutsideLink
                     ));
    env.finish();
  end
endmodule
