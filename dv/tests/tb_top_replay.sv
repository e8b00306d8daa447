// Lock loss with a front end that resends from 1,000 ticks back

`timescale 1ps / 1ps

module tb_top_replay;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  // Apply the stale rule for items behind their link's newest slice to the
  // model's hits as they arrive. A hit of the newest slice or later is placed and
  // moves the link's newest slice, and so does an idle inside or beyond the window.
  class bw_replay_rule extends bw_env_hook;
    int unsigned cursor;
    int newest[24];
    longint unsigned words_seen[24];
    int unsigned made_stale[24];
    int unsigned markers_placed[24];

    function new();
      foreach (newest[l]) newest[l] = -1;
    endfunction

    virtual function void cycle(bw_env env);
      bw_ref_model model;
      model = env.model;
      if (model.run == null) return;

      // Markers of this cycle, at most one per link
      for (int l = 0; l < 24; l++) begin
        if (env.link_words[l] != words_seen[l]) begin
          words_seen[l] = env.link_words[l];
          if (env.mirror[l].out_marker &&
              env.mirror[l].out_marker_time >= model.run.start_time) begin
            int k;
            k = model.slice_of(env.mirror[l].out_marker_time);
            if (k >= model.run.oldest && k >= newest[l]) begin
              newest[l] = k;
              markers_placed[l]++;
            end
          end
        end
      end

      // Hits of this cycle, in arrival order
      while (cursor < model.hits.size()) begin
        tb_hit_t hit;
        int k;
        hit = model.hits[cursor];
        k   = hit.slice_index;
        if (hit.generation == model.generation && k >= 0) begin
          if (newest[hit.link] >= 0 && k < newest[hit.link]) begin
            model.hits[cursor].slice_index = -2;
            foreach (model.slice_hits[k][j]) begin
              if (model.slice_hits[k][j] == int'(cursor)) begin
                model.slice_hits[k].delete(j);
                break;
              end
            end
            made_stale[hit.link]++;
          end else if (k > newest[hit.link]) begin
            newest[hit.link] = k;
          end
        end
        cursor++;
      end
    endfunction
  endclass


  localparam int unsigned ReplayLink = 5;
  localparam int unsigned SlowLink = 17;
  localparam int unsigned ReplayTicks = 1000;

  initial begin
    bw_env env;
    bw_replay_rule rule;
    tb_param_set_t set;
    tb_time_t start_time;
    tb_link_stats_t stats;
    int unsigned stale_before;
    int unsigned others_stale;

    env = new("tb_top_replay", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 1_500_000;
    rule = new();
    env.add_hook(rule);
    env.start();

    // Keep one link 1,500 ticks behind, so the slices the replay reaches stay open
    set = tb_default_set();
    set.slice_ticks = 256;
    set.window = 8;
    env.set_traffic(24'hFF_FFFF, 20.0, 1.0, 20.0, 1.0);
    env.set_skew(200, 2);
    env.fe[ReplayLink].latency = 0;
    env.fe[SlowLink].latency = 1500;
    start_time = 48'h0000_0001_0000;
    env.start_run(set, start_time, 32'd500);

    // Make the replayed link lose lock and send again from 1,000 ticks back
    env.wait_ticks(6 * 256 + 100);
    stale_before = rule.made_stale[ReplayLink];
    $display("[%0d] link %0d: newest slice %0d, %0d hits and %0d idles seen", env.clock.cycle,
             ReplayLink, rule.newest[ReplayLink], rule.cursor, rule.markers_placed[ReplayLink]);
    $display("[%0d] link %0d loses lock and resends from %0d ticks back", env.clock.cycle,
             ReplayLink, ReplayTicks);
    env.fe[ReplayLink].rewind(ReplayTicks);
    env.wait_ticks(8 * 256);
    $display("[%0d] %0d hits of link %0d lie behind its newest slice", env.clock.cycle,
             rule.made_stale[ReplayLink] - stale_before, ReplayLink);
    bw_report::check(
        rule.made_stale[ReplayLink] - stale_before >= 100, $sformatf(
        "only %0d hits resent behind the newest slice", rule.made_stale[ReplayLink] - stale_before
        ));
    foreach (rule.made_stale[l]) if (l != ReplayLink) others_stale += rule.made_stale[l];
    bw_report::check(others_stale == 0, $sformatf(
                     "%0d hits of other links behind their newest slice", others_stale));

    // Every counter, every record and the pages after the drain
    env.wait_ticks(4 * 256);
    env.stop_and_check();
    env.check_pages_idle();
    env.rc.read_link_stats(ReplayLink, stats);
    $display("[%0d] link %0d: placed %0d stale %0d lock losses %0d", env.clock.cycle, ReplayLink,
             stats.placed, stats.stale, stats.lock_losses);
    bw_report::check(stats.lock_losses == 1, $sformatf(
                     "link %0d lock losses %0d, expected 1", ReplayLink, stats.lock_losses));
    bw_report::check(stats.stale >= rule.made_stale[ReplayLink], $sformatf(
                     "link %0d SNAP_STALE %0d, below the %0d resent hits",
                     ReplayLink,
                     stats.stale,
                     rule.made_stale[ReplayLink]
                     ));
    env.finish();
  end
endmodule
