// Admission control under overload, shared by the admission tests

`timescale 1ps / 1ps

module bw_adm_test #(
    parameter string Name = "tb_top_adm_r2_truncate",
    parameter string Scenario = "r2",
    parameter bit Policy = 1'b1,
    parameter bit IgnoreHold = 1'b0,
    parameter int unsigned Slices = 1000
);
  import bw_tb_pkg::*;

  localparam bit Hold = 1'b0;
  localparam bit Truncate = 1'b1;

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;

  // Hold an uplink in XOFF from the eighth beat of a record
  task automatic xoff_mid_record(int unsigned u, longint unsigned cycles);
    env.wait_record_beat(u, 8);
    env.serializer[u].force_xoff = 1;
    $display("[%0d] %s: uplink %0d in XOFF for %0d cycles from beat 8 of a record",
             env.clock.cycle, Name, u, cycles);
    fork
      env.watch_forced_xoff(u);
      begin
        env.wait_cycles(cycles);
        env.serializer[u].force_xoff = 0;
      end
    join
  endtask

  task automatic all_xoff(int unsigned ticks);
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 1;
    $display("[%0d] %s: every uplink in XOFF for %0d ticks", env.clock.cycle, Name, ticks);
    adm.run_ticks(ticks, 200);
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
    $display("[%0d] %s: XOFF released", env.clock.cycle, Name);
  endtask

  // Hold every uplink in XOFF until STATUS shows overload, and then for some ticks more
  task automatic xoff_until_overload(int unsigned extra_ticks);
    bit [31:0] status;
    int unsigned waited;
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 1;
    waited = 0;
    do begin
      env.wait_ticks(16);
      waited += 16;
      env.rc.read(RegStatus, status);
    end while (!status[16] && waited < 4000);
    bw_report::check(status[16], $sformatf("no overload after %0d ticks of XOFF", waited));
    $display("[%0d] %s: overload after %0d ticks of XOFF on every uplink", env.clock.cycle, Name,
             waited);
    adm.run_ticks(extra_ticks, 50);
  endtask

  // Release XOFF and wait until STATUS shows overload clear, which only the
  // closed slices' drain can bring
  task automatic drain_until_clear(output bit [31:0] entries);
    bit [31:0] status;
    bit [31:0] pages;
    int unsigned waited;
    env.rc.read(RegPagesUsed, pages);
    env.rc.read(RegStatus, status);
    bw_report::check(status[16], $sformatf("overload clear under XOFF with %0d pages used", pages));
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
    $display("[%0d] %s: XOFF released with %0d pages used", env.clock.cycle, Name, pages);
    waited = 0;
    do begin
      env.wait_ticks(16);
      waited += 16;
      env.rc.read(RegStatus, status);
    end while (status[16] && waited < 4000);
    env.rc.read(RegOverloadEntries, entries);
    env.rc.read(RegPagesUsed, pages);
    bw_report::check(!status[16], $sformatf("overload still set %0d ticks after XOFF", waited));
    $display("[%0d] %s: overload clear %0d ticks after XOFF, %0d pages used, %0d entries",
             env.clock.cycle, Name, waited, pages, entries);
  endtask

  function automatic int unsigned held_link_ticks();
    int unsigned total;
    foreach (env.fe[l]) total += env.fe[l].held_ticks;
    return total;
  endfunction

  initial begin
    tb_param_set_t set;
    bit [31:0] peak;
    bit strict_counts;
    bit strict_hold;
    bit stopped;
    bit [31:0] entries;
    bit [31:0] entries_before;
    bit [31:0] commit_status;
    bit [31:0] value;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    env.watchdog_cycles = 1_500_000;
    env.scoreboard.allow_truncation = (Policy == Truncate) || IgnoreHold;
    env.allow_overflows = 1;
    strict_counts = 1;
    set = tb_default_set();
    set.policy = Policy;
    foreach (env.fe[l]) env.fe[l].ignore_hold = IgnoreHold;

    // Front ends that ignore hold overflow their receivers, whose lost frames the model cannot
    // see, so records are not required to hold every hit and the accounting check reads the
    // overflow counts instead
    env.scoreboard.allow_overflow_loss = IgnoreHold && (Policy == Hold);
    adm.expect_no_truncation = (Policy == Hold) && !IgnoreHold;

    // Under HOLD, validation keeps the open window below LOW, so front ends that obey hold
    // within 80 ticks leave no forced close once the closed slices have drained. These runs
    // allow no forced close and no lost hit at all.
    strict_hold = (Policy == Hold) && !IgnoreHold &&
        (Scenario == "r3" || Scenario == "dr4" || Scenario == "catchup");

    // Elsewhere a forced close may follow an overload with the pages at or above LOW, under
    // either policy, and its late hits may be stale
    adm.expect_no_forced_close = (Scenario == "dr10") || (Scenario == "overload") ||
        (Scenario == "drain_clear") || strict_hold;
    env.start();
    adm.start();

    case (Scenario)
      // One uplink in XOFF for 300 us at half load keeps a slot busy
      "r2": begin
        env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0, 2);
        env.set_skew(20, 1);
        adm.expect_overload = 1;
        adm.expect_hold = (Policy == Hold);
        env.start_run(set, 48'h0000_0200_0000, 32'd100);
        adm.run_ticks(12 * 256);
        xoff_mid_record(0, 180_000);
        adm.run_ticks(24 * 256);
      end

      // Two uplinks at full load with equal latency: hold must stop the overload
      "r3": begin
        set.uplinks = 2;
        set.high = 7000;
        env.watchdog_cycles = 2_500_000;
        env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
        env.set_skew(0, 1);
        foreach (env.fe[l]) env.fe[l].burst_words = 40;
        adm.expect_overload = 1;
        adm.expect_hold = 1;
        env.start_run(set, 48'h0000_0300_0000, 32'd0);
        adm.run_ticks(110 * 256);
      end

      // XOFF backlog with one link 40 us behind
      "dr3": begin
        env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
        env.set_skew(20, 2);
        env.fe[7].latency = 1600;
        foreach (env.fe[l]) env.fe[l].burst_words = 40;
        adm.expect_overload = 1;
        adm.expect_hold = (Policy == Hold);
        env.start_run(set, 48'h0000_0400_0000, 32'd500);
        adm.run_ticks(8 * 256);
        all_xoff(6000);
        adm.run_ticks(16 * 256);
      end

      // 16-tick slices at the headroom limit, front ends reacting at the full 80 ticks
      "dr4": begin
        set.slice_ticks = 16;
        set.window = 16;
        set.high = 8192 - 16 - 24 * (14 + 5);
        set.low = 4096;
        env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
        env.set_skew(8, 1);
        foreach (env.fe[l]) begin
          env.fe[l].burst_words = 40;
          env.fe[l].hold_worst_case = 1;
        end
        adm.expect_overload = 1;
        adm.expect_hold = (Policy == Hold) && !IgnoreHold;
        env.start_run(set, 48'h0000_0500_0000, 32'hFFFF_FF00);
        adm.run_ticks(40 * 16);
        all_xoff(3000);
        adm.run_ticks(200 * 16);

        // Front ends that ignore hold overflow their receivers under HOLD
        if (IgnoreHold && Policy == Hold) strict_counts = 0;
      end

      // Every uplink in XOFF for 5,000 ticks at full load, so the window falls
      // about 78 slices behind and must catch up before overload clears
      "catchup": begin
        set.slice_ticks = 64;
        set.window = 4;
        env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
        env.set_skew(8, 1);
        foreach (env.fe[l]) begin
          env.fe[l].full_rate = 1;
          env.fe[l].burst_words = 40;
        end
        adm.expect_overload = 1;
        adm.expect_hold = (Policy == Hold);
        env.start_run(set, 48'h0000_0900_0000, 32'd7000);
        adm.run_ticks(10 * 64);
        all_xoff(5000);
        adm.run_ticks(60 * 64);
      end

      // Link 7 stays silent in the mask, so slices close only by window depth and
      // the window is full whenever the links cross into the next slice. XOFF on
      // every uplink then brings the pages to HIGH with slots to spare.
      "full_window": begin
        set.slice_ticks = 64;
        set.window = 4;
        set.low = 700;
        set.high = 1100;
        env.set_traffic(24'hFF_FF7F, 34.0, 1.0, 6.0, 1.0);
        env.set_skew(4, 1);
        foreach (env.fe[l]) begin
          env.fe[l].full_rate = 1;
          env.fe[l].burst_words = 40;
        end
        adm.expect_overload = 1;
        env.start_run(set, 48'h0000_0A00_0000, 32'd64);
        adm.run_ticks(12 * 64);
        all_xoff(900);
        adm.run_ticks(30 * 64);
      end

      // Full load on four uplinks stays below HIGH
      "dr10": begin
        env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
        env.set_skew(1600, 4);
        foreach (env.fe[l]) env.fe[l].burst_words = 40;
        env.allow_overflows = 0;
        adm.expect_no_truncation = 1;
        adm.expect_no_overload = 1;
        env.start_run(set, 48'h0000_0600_0000, 32'd0);
        env.rc.write(RegPagesPeak, 32'h0);
        adm.run_ticks(30 * 256);
      end

      // Eight flooding links fill the buffer inside one open slice, at a
      // different point of each slice
      "close_fill": begin
        set.slice_ticks = 1024;
        set.window = 1;
        set.link_mask = 24'h00_00FF;
        set.low = 600;
        set.high = 700;
        env.set_traffic(24'h00_00FF, 200.0, 1.0, 60.0, 1.0);
        env.set_skew(4, 1);
        foreach (env.fe[l]) begin
          env.fe[l].burst_words = 60;
          env.fe[l].hits_per_tick = 3;
        end
        env.scoreboard.unchecked_flags = 8'h06;
        adm.expect_overload = 1;
        env.start_run(set, 48'h0000_0700_0000, 32'd900);
        for (int i = 0; i < 12; i++) begin
          int unsigned offset;
          offset = tb_range(0, 1023);
          adm.run_ticks(offset, 256);
          foreach (env.fe[l]) env.fe[l].quiet = (i % 2 == 1);
          adm.run_ticks(1024 - offset, 256);
        end
        foreach (env.fe[l]) env.fe[l].quiet = 0;
      end

      // Bursty sources at 60% mean load on two uplinks
      "overload": begin
        set.uplinks = 2;
        env.watchdog_cycles = 64'(Slices + 60) * 256 * 15 + 400_000;
        env.progress_cycles = 500_000;
        env.set_traffic(24'hFF_FFFF, 30.0, 2.0, 20.0, 2.0);
        env.set_skew(1600, 4);
        foreach (env.fe[l]) env.fe[l].burst_words = 40;
        adm.verbose = 0;
        env.start_run(set, 48'h0000_0800_0000, 32'd0);
        adm.run_ticks(Slices * 256, 2560);
      end

      // One open slice of 4,096 ticks at full load. Its record starts early while
      // the record of the slice before it still drains on another uplink, so no
      // forced close comes, and the buffer runs out under the started record.
      "late_truncate": begin
        set.slice_ticks = 4096;
        set.window = 1;
        set.low = 6200;
        set.high = 7800;
        env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
        env.set_skew(0, 4);
        foreach (env.fe[l]) begin
          env.fe[l].full_rate = 1;
          env.fe[l].burst_words = 40;
        end
        env.watchdog_cycles = 4_000_000;
        adm.expect_overload = 1;
        env.start_run(set, 48'h0000_0900_0000, 32'd0);
        adm.run_ticks(3 * 4096);
      end

      // One open slice of 256 ticks with a hit every other tick on every link, so
      // that the pages stay below LOW until XOFF. Pages then pass HIGH, and fall
      // below LOW only as the closed slices give their pages back, so the drain
      // alone clears overload, twice. The third overload meets STOP, and a START
      // comes while the stopped run still waits for its uplinks.
      "drain_clear": begin
        set.slice_ticks = 256;
        set.window = 1;
        set.low = 640;
        set.high = 1100;
        env.set_traffic(24'hFF_FFFF, 1.0, 1.0, 0.0, 1.0, 2);
        env.set_skew(4, 1);
        foreach (env.fe[l]) env.fe[l].burst_words = 40;
        adm.expect_overload = 1;
        adm.expect_hold = (Policy == Hold);
        env.start_run(set, 48'h0000_0B00_0000, 32'hFFFF_FFFC);
        adm.run_ticks(4 * 256);
        env.rc.read(RegOverloadEntries, entries);
        bw_report::check(entries == 0, $sformatf("OVERLOAD_ENTRIES %0d before any XOFF", entries));
        for (int pulse = 0; pulse < 2; pulse++) begin
          env.rc.read(RegOverloadEntries, entries_before);
          xoff_until_overload(100);
          drain_until_clear(entries);
          bw_report::check(entries > entries_before, $sformatf(
                           "OVERLOAD_ENTRIES %0d after XOFF, %0d before", entries, entries_before));
          adm.run_ticks(300, 100);
          env.rc.read(RegStatus, value);
          env.rc.read(RegOverloadEntries, entries_before);
          bw_report::check(!value[16] && entries_before == entries, $sformatf(
                           "STATUS %08h and OVERLOAD_ENTRIES %0d, %0d at the clear", value,
                           entries_before, entries));
        end
        xoff_until_overload(40);
        env.stop_at_block_newest();
        stopped = 1;
        adm.run_ticks(100, 50);

        // Write START while the stopped run cannot drain, which must be ignored
        // and give no page back
        env.rc.read(RegCommitStatus, commit_status);
        env.rc.write(RegIrqStatus, 32'h3);
        env.rc.write(RegFirstSliceId, 32'h5000_0000);
        env.rc.write(RegControl, 32'h1);
        adm.run_ticks(100, 50);
        env.rc.read(RegCommitStatus, value);
        bw_report::check(value == commit_status, $sformatf(
                         "COMMIT_STATUS %08h after START while draining, %08h before", value,
                         commit_status));
        env.rc.read(RegIrqStatus, value);
        bw_report::check(value[1:0] == 0, $sformatf("IRQ_STATUS %08h after START while draining",
                                                    value));
        env.rc.read(RegStatus, value);
        bw_report::check(!value[0] && !value[1] && value[16], $sformatf(
                         "STATUS %08h after START while draining, expected stopped in overload",
                         value));
        foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
      end

      default: $fatal(1, "%s: unknown scenario %s", Name, Scenario);
    endcase

    // Stop, drain and account for every hit
    adm.poll_status();
    env.quiesce_links();
    if (!stopped) env.rc.run_stop();
    env.rc.wait_drained(8000);

    // A drained run leaves overload clear and every link released
    if (Scenario == "drain_clear") begin
      env.rc.read(RegStatus, value);
      bw_report::check(value[1] && !value[16] && !value[17], $sformatf(
                       "STATUS %08h after the drain", value));
      env.rc.read(RegHoldLinks, value);
      bw_report::check(value == 0, $sformatf("HOLD_LINKS %08h after the drain", value));
    end
    env.check_run_complete();
    if (strict_counts) env.check_counters();
    adm.check_final();
    adm.check_accounted(!strict_counts, Scenario != "full_window");
    if (adm.expect_no_truncation && Scenario != "close_fill") env.check_no_loss(!strict_hold);

    // Under TRUNCATE, slices truncated for overload come in one run per overload entry
    if (Policy == Truncate &&
        Scenario inside {"r2", "dr3", "dr4", "catchup", "full_window", "drain_clear"})
      adm.check_truncated_runs();

    // The pages alone must have set overload with the window full
    if (Scenario == "full_window") begin
      bw_report::check(adm.truncated_records != 0, "no slice truncated");
      bw_report::check(adm.slots_upper_peak < 32 - int'(adm.slot_reserve(0)), $sformatf(
                       "slot bound reached %0d, so overload may have come from slots",
                       adm.slots_upper_peak));
    end

    // Report the scenario's figures
    env.rc.read(RegPagesPeak, peak);
    $display("[%0d] %s: %0d records, %0d truncated, %0d forced, peak %0d pages, %0d link-ticks held",
             env.clock.cycle, Name, env.model.run.records, adm.truncated_records,
             adm.forced_records, peak[13:0], held_link_ticks());
    $display("[%0d] %s: %0d early records, %0d of them forced closed, %0d truncated after they started",
             env.clock.cycle, Name, env.scoreboard.early_records,
             env.scoreboard.early_closes.exists(CLOSE_FORCED) ?
             env.scoreboard.early_closes[CLOSE_FORCED] : 0,
             env.scoreboard.truncated_late_records);
    if (Scenario == "late_truncate")
      bw_report::check(env.scoreboard.truncated_late_records != 0,
                       "no slice was truncated after its record started");
    if (Scenario == "dr10")
      bw_report::check(peak[13:0] < 6144, $sformatf("PAGES_PEAK %0d is not below 75%% (6144)",
                                                  peak[13:0]));
    if (Scenario == "overload") begin
      int unsigned truncated;
      truncated = env.model.run.truncated.size();
      $display("Overload result: %s, %0d slices of 256 ticks, %0d truncated (%0.2f%%, target below 1%%), %0d hits, %0d errors",
               Policy ? "TRUNCATE" : "HOLD", env.model.run.records, truncated,
               100.0 * truncated / env.model.run.records, env.model.hits.size(),
               bw_report::errors);
      bw_report::check(env.model.run.records >= Slices, $sformatf("only %0d slices emitted",
                                                                env.model.run.records));
      if (Policy == Truncate)
        bw_report::check(100 * truncated < env.model.run.records, $sformatf(
                         "%0d of %0d slices truncated, target below 1 in 100", truncated,
                         env.model.run.records));
      else env.check_no_loss();
    end
    env.finish();
  end
endmodule
