// Front ends that send their held hits after HOLD

`timescale 1ps / 1ps

module bw_hold_backlog_test #(
    parameter string Name = "tb_top_hold_backlog",
    parameter int unsigned SliceTicks = 16,
    parameter int unsigned Window = 16,
    parameter int unsigned Uplinks = 4,
    parameter int unsigned HitSpacing = 5,
    parameter int unsigned Low = 1400,
    parameter int unsigned High = 1500,
    parameter bit Truncate = 1'b0,
    parameter bit PagesFirst = 1'b0,
    parameter int unsigned StallCycles = 9500
);
  import bw_tb_pkg::*;

  localparam int unsigned ReactionTicks = 60;
  localparam int unsigned Stalls = 2;
  localparam int unsigned SlotReserve = (80 + SliceTicks - 1) / SliceTicks + 1;
  localparam bit [31:0] FirstId = 32'd700;
  localparam tb_time_t StartTime = 48'h0000_1500_0000;

  typedef bit [66:0] hit_key_t;

  // Stall state and the admission monitor, which the watch reads
  bw_adm_monitor adm;
  bit stalled;
  int unsigned stall_rises;

  // Watch fe_hold, link words and records for the per-link report
  class backlog_watch extends bw_env_hook;
    bit counting;
    bit [23:0] last_hold;
    longint unsigned hold_cycles[24];
    longint unsigned edge_cycle[24][$];
    bit edge_level[24][$];
    bit after_fall[24];
    longint unsigned last_word_cycle[24];
    int unsigned run_length[24];
    int unsigned longest_run[24];
    int unsigned tick_words[24][15];
    int burst[24][15];
    int burst_peak[24];
    int unsigned record_hits[24];
    int unsigned record_copies[24][hit_key_t];
    bit [23:0] reported_hold;
    int unsigned changes;

    // Report each rise and fall of hold on any link, as the pins stand at the
    // clock edge before the environment's step
    virtual function void before_step(bw_env env);
      if (env.phy.hold != reported_hold && env.clock.cycle > 100) begin
        changes++;
        if (changes <= 40)
          $display("[%0d] %s: fe_hold %06h", env.clock.cycle, Name, env.phy.hold);

        // Check that the pages, not the slot ring, raise the first hold of each stall
        if (PagesFirst && stalled && reported_hold == 0 && stall_rises == 0) begin
          stall_rises++;
          $display("[%0d] %s: first hold of the stall with at most %0d slots in use", env.clock.cycle,
                   Name, adm.slots_used_upper());
          bw_report::check(adm.slots_used_upper() < 32 - SlotReserve, $sformatf(
                           "hold rose with up to %0d slots in use, so the slot ring may have raised it",
                           adm.slots_used_upper()));
        end
      end
      reported_hold = env.phy.hold;
    endfunction

    // The burst is the most words above one a tick over any whole number of
    // ticks, which the Word format bounds at 24. Each of the 15 phases ends a
    // 15-cycle span every cycle in turn, and keeps the best run of spans ending there.
    virtual function void cycle(bw_env env);
      int phase;
      phase = int'((env.clock.cycle + 1) % 15);
      for (int l = 0; l < 24; l++) begin
        if (counting && env.phy.hold[l]) hold_cycles[l]++;
        if (last_hold[l] != env.phy.hold[l]) begin
          edge_cycle[l].push_back(env.clock.cycle);
          edge_level[l].push_back(env.phy.hold[l]);
          after_fall[l] = !env.phy.hold[l];
        end
        if (burst[l][phase] < 0) burst[l][phase] = 0;
        burst[l][phase] += int'(tick_words[l][phase]) - 1;
        if (burst[l][phase] > burst_peak[l]) burst_peak[l] = burst[l][phase];
        tick_words[l][phase] = 0;
      end
      last_hold = env.phy.hold;
    endfunction

    // Count back-to-back words and the words of every open span
    virtual function void word(bw_env env, int unsigned link, tb_word_t word);
      if (env.clock.cycle == last_word_cycle[link] + 1) run_length[link]++;
      else run_length[link] = 1;
      last_word_cycle[link] = env.clock.cycle;
      if (after_fall[link] && run_length[link] > longest_run[link])
        longest_run[link] = run_length[link];
      foreach (tick_words[link][phase]) tick_words[link][phase]++;
    endfunction

    // Keep every hit of every slice record by link, time and payload
    virtual function bit take_record(bw_env env, bw_record record);
      int position;
      int trailer;
      tb_time_t start;
      if (record.items.size() < TbHeaderItems + TbTrailerItems) return 0;
      if (record.items[0][31:16] != {4'hF, 4'h0, TbRecordFormat}) return 0;
      start = tb_time_t'({record.items[3][15:0], record.items[2]});
      trailer = record.items.size() - TbTrailerItems;
      position = TbHeaderItems;
      while (position < trailer) begin
        bit [31:0] control;
        int link;
        int count;
        control = record.items[position];
        link = int'(control[20:16]);
        count = int'(control[15:0]);
        if (control[31:28] != 4'hC || link >= 24 || position + 1 + count > trailer) break;
        for (int i = 1; i <= count; i++) begin
          bit [31:0] item;
          hit_key_t key;
          item = record.items[position+i];
          if (item[31]) continue;
          key = {48'(start + tb_time_t'(item[30:19])), item[18:0]};
          record_hits[link]++;
          if (record_copies[link].exists(key)) record_copies[link][key]++;
          else record_copies[link][key] = 1;
        end
        position += 1 + count;
        if (position % 2 != 0) position++;
      end
      return 0;
    endfunction

    // Tell how fe_hold of a link stood at a cycle, and since when
    function string hold_at(int unsigned link, longint unsigned cycle);
      for (int i = edge_cycle[link].size() - 1; i >= 0; i--)
      if (edge_cycle[link][i] <= cycle)
        return $sformatf("%0d cycles after fe_hold %s", cycle - edge_cycle[link][i],
                         edge_level[link][i] ? "rose" : "fell");
      return "before any change of fe_hold";
    endfunction
  endclass

  bw_tb_harness harness ();

  bw_env env;
  backlog_watch watch;

  // Report each link's counters and words, and match every frame sent against the records
  task automatic report_links();
    int unsigned frame_hits[24][longint unsigned];
    int unsigned frame_sent[24][longint unsigned];
    tb_time_t frame_first[24][longint unsigned];
    tb_time_t frame_last[24][longint unsigned];
    int unsigned matched[24];
    int unsigned whole_total;
    int unsigned part_total;
    int unsigned unmatched_total;
    int unsigned unfound_total;
    int unsigned lost_total;
    int unsigned stale_total;
    int unsigned truncated_total;
    int unsigned listed;

    // Group the hits by frame, whose hits all commit with its trailer. A hit of a
    // truncated slice counts as accounted for.
    foreach (env.model.hits[i]) begin
      tb_hit_t hit;
      hit_key_t key;
      int unsigned l;
      hit = env.model.hits[i];
      if (hit.generation != env.model.generation) continue;
      l = hit.link;
      key = {48'(hit.tick_time), hit.payload};
      if (!frame_hits[l].exists(hit.commit_cycle)) begin
        frame_hits[l][hit.commit_cycle] = 0;
        frame_sent[l][hit.commit_cycle] = 0;
        frame_first[l][hit.commit_cycle] = hit.tick_time;
      end
      frame_last[l][hit.commit_cycle] = hit.tick_time;
      frame_hits[l][hit.commit_cycle]++;
      if (watch.record_copies[l].exists(key) && watch.record_copies[l][key] != 0) begin
        watch.record_copies[l][key]--;
        frame_sent[l][hit.commit_cycle]++;
        matched[l]++;
        if (!hit.found) unfound_total++;
      end else if (hit.slice_index >= 0 && env.model.run.truncated.exists(hit.slice_index)) begin
        frame_sent[l][hit.commit_cycle]++;
      end
    end

    for (int l = 0; l < 24; l++) begin
      tb_link_stats_t stats;
      int unsigned whole;
      int unsigned part;
      whole = 0;
      part = 0;
      env.rc.read_link_stats(l, stats);
      foreach (frame_hits[l][c]) begin
        if (frame_sent[l][c] == frame_hits[l][c]) continue;
        if (frame_sent[l][c] == 0) whole++;
        else part++;
      end
      whole_total += whole;
      part_total += part;
      stale_total += stats.stale;
      truncated_total += stats.truncated;
      unmatched_total += watch.record_hits[l] - matched[l];
      if (env.mirror[l].frames > stats.frames) lost_total += env.mirror[l].frames - stats.frames;
      $display("[%0d] %s: link %2d: FRAMES %0d of %0d sent, OVERFLOWS %0d, HITS %0d of %0d sent, PLACED %0d, STALE %0d, TRUNCATED %0d, %0d in records, %0d frames missing whole and %0d in part, fe_hold %0d cycles, longest run %0d words after a fall, burst %0d words",
               env.clock.cycle, Name, l, stats.frames, env.mirror[l].frames, stats.overflows,
               stats.hits, env.mirror[l].hits, stats.placed, stats.stale, stats.truncated,
               watch.record_hits[l],
               whole, part,
               watch.hold_cycles[l], watch.longest_run[l], watch.burst_peak[l]);
    end

    // List the frames missing from the records, with the state of their link's hold
    for (int l = 0; l < 24; l++) begin
      foreach (frame_hits[l][c]) begin
        if (frame_sent[l][c] == frame_hits[l][c]) continue;
        listed++;
        if (listed > 64) continue;
        $display("[%0d] %s: link %2d: frame from %0h to %0h with %0d hits, %0d in records or truncated slices, trailer at cycle %0d, %s",
                 env.clock.cycle, Name, l, frame_first[l][c], frame_last[l][c], frame_hits[l][c],
                 frame_sent[l][c], c, watch.hold_at(l, c));
      end
    end
    $display("[%0d] %s: %0d frames missing whole from the records and %0d in part, %0d not counted in FRAMES, STALE %0d, TRUNCATED %0d, %0d hits in records that no frame sent, %0d hits in records that the scoreboard did not match",
             env.clock.cycle, Name, whole_total, part_total, lost_total, stale_total,
             truncated_total, unmatched_total, unfound_total);
  endtask

  // Join the watch from a process of its own, declared ahead of the test's, so
  // that the stimulus of each seed stays as it was without it. Static processes
  // take their random seeds in the order they are declared.
  initial begin
    wait (env != null);
    watch = new();
    env.add_hook(watch);
    void'($value$plusargs("MAX_ERRORS=%d", bw_report::max_printed));
  end

  initial begin
    tb_param_set_t set;
    bit [31:0] status;
    bit [31:0] pages;
    int unsigned kept_peak;
    tb_time_t lag_peak;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    adm.expect_overload = 1;
    adm.expect_hold = !Truncate;
    adm.start_hold_run(400_000, .beats_per_15(0), .truncate(Truncate));

    // Set the thresholds, which lie far above the pages in use unless pages must set overload
    set = adm.hold_set(SliceTicks, Window, Truncate);
    set.uplinks = Uplinks;
    set.low = Low;
    set.high = High;

    // Send one hit every HitSpacing ticks, 3 to 10 ticks behind, obey hold at the last
    // of 60 ticks, and keep the hits made while held to send them once hold falls
    adm.hold_traffic(1.0, 0.0, HitSpacing, 3, 10);
    adm.keep_held_hits(ReactionTicks);
    $display("[%0d] %s: %s, %0d-tick slices, window %0d, %0d uplinks, one hit every %0d ticks, LOW %0d, HIGH %0d",
             env.clock.cycle, Name, Truncate ? "TRUNCATE" : "HOLD", SliceTicks, Window, Uplinks,
             HitSpacing, Low, High);
    env.start_run(set, StartTime, FirstId);
    watch.counting = 1;
    adm.run_ticks(360, 60);

    // Stall every uplink until the slot ring or the pages set overload, then let the backlog go
    for (int stall = 0; stall < Stalls; stall++) begin
      stall_rises = 0;
      stalled = 1;
      foreach (env.serializer[u]) env.serializer[u].force_xoff = 1;
      $display("[%0d] %s: every uplink in XOFF for %0d cycles", env.clock.cycle, Name,
               StallCycles);
      env.wait_cycles(StallCycles / 2);
      env.rc.read(bw_adm_reg::Status, status);
      env.rc.read(bw_adm_reg::PagesUsed, pages);
      $display("[%0d] %s: STATUS %08h, PAGES_USED %0d in the stall", env.clock.cycle, Name, status,
               pages);
      bw_report::check(status[16], $sformatf("STATUS %08h, no overload in the stall", status));
      if (PagesFirst)
        bw_report::check(pages >= Low, $sformatf("PAGES_USED %0d in the stall, below LOW", pages));
      env.wait_cycles(StallCycles - StallCycles / 2);
      stalled = 0;
      foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
      $display("[%0d] %s: XOFF released", env.clock.cycle, Name);
      adm.run_ticks(1200, 60);
    end

    // Report the backlog, which only a held front end can build
    foreach (env.fe[l]) begin
      if (env.fe[l].backlog_peak > kept_peak) kept_peak = env.fe[l].backlog_peak;
      if (env.fe[l].backlog_lag_peak > lag_peak) lag_peak = env.fe[l].backlog_lag_peak;
    end
    $display("[%0d] %s: up to %0d hits kept while held, lag up to %0d ticks", env.clock.cycle,
             Name, kept_peak, lag_peak);
    if (Truncate) begin
      bw_report::check(kept_peak == 0, $sformatf("a front end kept %0d hits under TRUNCATE",
                                                 kept_peak));
      bw_report::check(adm.truncated_records != 0, "no slice truncated after the stalls");
    end else begin
      bw_report::check(kept_peak != 0, "no front end kept a hit while held");
    end

    // Stop, drain and account for every hit
    adm.drain_hold_run();
    adm.check_hold_run(.judge(0), .truncate(Truncate));
    report_links();
    env.finish();
  end
endmodule

module tb_top_hold_backlog;
  bw_hold_backlog_test #(.Name("tb_top_hold_backlog")) test ();
endmodule

module tb_top_hold_backlog_slice32;
  bw_hold_backlog_test #(
      .Name("tb_top_hold_backlog_slice32"),
      .SliceTicks(32),
      .Window(8),
      .StallCycles(24000)
  ) test ();
endmodule

module tb_top_hold_backlog_two_uplinks;
  bw_hold_backlog_test #(
      .Name("tb_top_hold_backlog_two_uplinks"),
      .Uplinks(2)
  ) test ();
endmodule

module tb_top_hold_backlog_sparse;
  bw_hold_backlog_test #(
      .Name("tb_top_hold_backlog_sparse"),
      .HitSpacing(20)
  ) test ();
endmodule

module tb_top_hold_backlog_pages;
  bw_hold_backlog_test #(
      .Name("tb_top_hold_backlog_pages"),
      .Window(4),
      .Low(300),
      .High(400),
      .PagesFirst(1'b1)
  ) test ();
endmodule

module tb_top_hold_backlog_truncate;
  bw_hold_backlog_test #(
      .Name("tb_top_hold_backlog_truncate"),
      .Truncate(1'b1)
  ) test ();
endmodule
