// Run stop with four early records

`timescale 1ps / 1ps

module tb_top_ct_stop;
  import bw_tb_pkg::*;

  localparam int unsigned SilentLink = 23;
  localparam int unsigned WantedEarly = 4;

  bw_tb_harness harness ();

  bw_env env;

  // Count the uplinks whose record in progress is for a slice the model holds open
  function automatic int unsigned early_in_flight();
    int unsigned count;
    bw_run_info run;
    run = env.model.run;
    count = 0;
    foreach (env.serializer[u]) begin
      bw_record record;
      int k;
      record = env.serializer[u].current;
      if (record == null || record.items.size() < 2) continue;
      k = int'(record.items[1] - run.first_id);
      if (!run.close_cycle.exists(k)) count++;
    end
    return count;
  endfunction

  // Highest slice whose record has begun on any uplink
  function automatic int started_highest();
    int highest;
    bw_run_info run;
    run = env.model.run;
    highest = -1;
    foreach (run.record_first[k]) if (k > highest) highest = k;
    foreach (env.serializer[u]) begin
      bw_record record;
      record = env.serializer[u].current;
      if (record != null && record.items.size() >= 2 &&
          int'(record.items[1] - run.first_id) > highest)
        highest = int'(record.items[1] - run.first_id);
    end
    return highest;
  endfunction

  initial begin
    tb_param_set_t set;
    int unsigned waited;
    int unsigned seen;
    int unsigned most;
    bit [31:0] newest;
    int unsigned stopped_early;
    bw_run_info run;

    env = new("tb_top_ct_stop", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 1_500_000;
    env.start();

    // Short slices and a deep window, closed only by depth while one link stays
    // silent, so several records wait for their slices at once
    set = tb_default_set();
    set.slice_ticks = 20;
    set.window = 16;
    env.set_traffic(~(24'(1) << SilentLink), 34.0, 1.0, 6.0, 1.0);
    env.set_skew(0, 4);
    foreach (env.fe[l]) begin
      env.fe[l].full_rate = 1;
      env.fe[l].burst_words = 40;
    end
    env.start_run(set, 48'h0000_3000_0000, 32'd500);

    // Stop as soon as every uplink carries a record of an open slice
    env.wait_ticks(40 * set.slice_ticks);
    waited = 0;
    seen = 0;
    most = 0;
    do begin
      env.wait_cycles(1);
      waited++;
      seen = early_in_flight();
      if (seen > most) most = seen;
    end while (seen < WantedEarly && waited < 400 * set.slice_ticks * 15);
    $display("[%0d] tb_top_ct_stop: %0d records of open slices in flight after %0d cycles (at most %0d)",
             env.clock.cycle, seen, waited, most);
    bw_report::check(seen >= WantedEarly, $sformatf(
                     "never saw %0d records of open slices in flight at once", WantedEarly));
    env.rc.run_stop();

    // The model opens slices ahead of the block, so take the newest the block
    // opened, which must lie between the last slice with a record under way and
    // the model's newest
    env.rc.read(RegNewestSlice, newest);
    run = env.model.run;
    bw_report::check(
        int'(newest - run.first_id) <= run.newest &&
                     int'(newest - run.first_id) >= started_highest(), $sformatf(
        "NEWEST_SLICE %0d after the stop, expected %0d to %0d",
        newest,
        run.first_id + started_highest(),
        run.first_id + run.newest
        ));
    env.model.stopped_at_newest(int'(newest - run.first_id));
    env.rc.wait_drained();
    env.check_run_complete();
    env.quiesce_links();
    env.check_counters();

    // Count the early records that the stop closed
    run = env.model.run;
    stopped_early = 0;
    foreach (run.record_early[k])
    if (run.record_early[k] && run.record_reason.exists(k) && run.record_reason[k] == CLOSE_STOP)
      stopped_early++;
    $display("[%0d] tb_top_ct_stop: %0d early records, %0d of them closed by the stop",
             env.clock.cycle, env.scoreboard.early_records, stopped_early);
    bw_report::check(stopped_early >= WantedEarly, $sformatf(
                     "%0d early records closed by the stop, expected %0d", stopped_early,
                     WantedEarly));
    env.finish();
  end
endmodule
