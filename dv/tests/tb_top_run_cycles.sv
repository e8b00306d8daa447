// Back-to-back runs with traffic across START and STOP

`timescale 1ps / 1ps

module tb_top_run_cycles;
  import bw_tb_pkg::*;

  localparam int unsigned LinkTimeout = 6000;
  localparam int unsigned Lead = 160;
  localparam int unsigned Behind = 40;
  localparam int unsigned StopTraffic = 60;
  localparam int unsigned QuietTimeout = 120_000;
  localparam int unsigned QuietLead = 4500;
  localparam bit [31:0] ThirdId = 32'h7FFF_FFF0;

  bw_tb_harness harness ();

  bw_env env;

  // Check the run-control state that an accepted START leaves at once
  task automatic check_started(bit [31:0] first_id, int unsigned window);
    bit [31:0] value;
    env.rc.read(RegStatus, value);
    bw_report::check(value[0] && !value[1] && !value[3] && value[12:8] == 5'(window),
                     $sformatf("STATUS %08h after START, expected running with %0d open slices",
                               value, window));
    env.rc.read(RegNewestSlice, value);
    bw_report::check(value == first_id + window - 1, $sformatf(
                     "NEWEST_SLICE %08h after START, expected %08h", value, first_id + window - 1));
    env.rc.read(RegEpoch, value);
    bw_report::check(value[15:0] == 0, $sformatf("EPOCH %08h after START", value));
    env.check_dead_links(24'h00_0000);
  endtask

  // Start a run Lead ticks ahead of the detector clock, with TIME messages on
  // every tick around the START, and let the links send hits from before it
  task automatic start_with_lead(tb_param_set_t set, bit [31:0] first_id,
                                 output tb_time_t start_time);
    env.time_interval = 1;
    start_time = env.clock.now + Lead;
    env.start_run(set, start_time, first_id);
    foreach (env.fe[l]) env.fe[l].hits_from = start_time - Lead;
    after_start(set, first_id, start_time);
  endtask

  // Start a run Behind ticks behind the detector clock while every link sends,
  // so that hits of the run reach the block on both sides of the START
  task automatic start_under_traffic(tb_param_set_t set, bit [31:0] first_id,
                                     output tb_time_t start_time);
    env.time_interval = 1;
    start_time = env.clock.now - Behind;
    env.start_run(set, start_time, first_id, 1);
    foreach (env.fe[l]) env.fe[l].hits_from = start_time - Behind;
    after_start(set, first_id, start_time);
  endtask

  // Check the new run, then put TIME messages back on their grid
  task automatic after_start(tb_param_set_t set, bit [31:0] first_id, tb_time_t start_time);
    $display("[%0d] %s: run from %0h, slice %08h, %0d ticks, window %0d", env.clock.cycle,
             env.name, start_time, first_id, set.slice_ticks, set.window);
    check_started(first_id, set.window);
    env.wait_ticks(20);
    env.time_interval = 64;
  endtask

  // Stop with the links still sending, drain, check the run and take its counters
  // as the base of the next
  task automatic stop_with_traffic();
    env.wait_ticks(3);
    env.stop_at_block_newest();
    env.wait_ticks(StopTraffic);
    env.quiesce_links();
    env.rc.wait_drained();
    env.check_run_complete();
    env.check_counters();
    env.note_run_base();
  endtask

  // Require the record of slice k to show a close reason and dead links
  function automatic void check_close(int k, bw_close_e reason, bit [23:0] dead);
    bw_run_info run;
    run = env.model.run;
    if (!run.record_reason.exists(k)) begin
      bw_report::error($sformatf("slice %08h: no record", run.first_id + k));
      return;
    end
    bw_report::check(run.record_reason[k] == reason && run.record_dead[k] == dead, $sformatf(
                     "slice %08h: %s close with links %06h dead in cycle %0d, expected %s with %06h",
                     run.first_id + k, run.record_reason[k].name(), run.record_dead[k],
                     run.close_cycle[k], reason.name(), dead));
  endfunction

  initial begin
    tb_param_set_t set;
    tb_param_set_t next;
    tb_time_t start_time;
    tb_link_stats_t stats;
    bit accepted;
    int unsigned reason;
    int depth_then_watermark;
    int unsigned either;
    int unsigned either_placed;
    longint unsigned start_cycle;
    bw_run_info run;

    env = new("tb_top_run_cycles", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 600_000;
    env.scoreboard.debug_records = 4;
    env.start();
    env.rc.set_link_timeout(LinkTimeout);
    env.set_traffic(24'hFF_FFFF, 10.0, 1.0, 20.0, 1.0);
    env.set_skew(40, 1);

    // Send on every link before any run, after one TIME message
    env.timing_enabled = 1;
    env.time_now = 1;
    env.wait_cycles(100);
    env.start_links(env.clock.now);
    env.wait_ticks(200);

    // Run 1 starts under the traffic, first slice IDs across the wrap
    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 4;
    start_under_traffic(set, 32'hFFFF_FFFE, start_time);
    env.wait_ticks(12 * 64);
    stop_with_traffic();
    either = 0;
    either_placed = 0;
    foreach (env.model.hits[i])
    if (env.model.hits[i].start_either) begin
      either++;
      if (env.model.hits[i].found) either_placed++;
    end
    $display("[%0d] %s: %0d hits of run 1 came around its START, %0d of them placed",
             env.clock.cycle, env.name, either, either_placed);
    bw_report::check(either != 0, "no hit of run 1 came around its START");
    for (int l = 0; l < 24; l++) begin
      bw_report::check(env.run_base[l].prerun != 0 && env.run_base[l].placed != 0, $sformatf(
                       "link %0d: %0d pre-run and %0d placed hits in run 1", l,
                       env.run_base[l].prerun, env.run_base[l].placed));
    end

    // Run 2 at once, link 7 silent, window 1, and a commit for the second slice
    // that deepens the window
    set.slice_ticks = 256;
    set.window = 1;
    set.uplinks = 2;
    env.fe[7].silent = 1;
    start_with_lead(set, 32'h0000_0100, start_time);
    env.rc.commit_at_slice(32'h0000_0100, accepted, reason);
    bw_report::check(!accepted && reason == ReasonTargetOpened, $sformatf(
                     "commit for the first slice: accepted %0d, reason %0d", accepted, reason));
    next = set;
    next.slice_ticks = 128;
    next.window = 3;
    next.uplinks = 4;
    env.rc.stage_set(next);
    env.rc.commit_at_slice(32'h0000_0101, accepted, reason);
    bw_report::check(accepted, $sformatf("commit for the second slice refused, reason %0d",
                                         reason));
    bw_report::check(env.clock.cycle + 500 < env.model.run.start_cycle + LinkTimeout - 1500,
                     "commits took too long to check link 7 alive");
    env.wait_cycles(int'(env.model.run.start_cycle + LinkTimeout - 1500 - env.clock.cycle));
    env.check_dead_links(24'h00_0000);
    env.wait_cycles(2000);
    env.check_dead_links(24'h00_0080);
    env.wait_ticks(10 * 128);
    env.check_dead_links(24'h00_0080);

    // Write run 3's START in the first access after STATUS shows run 2 drained.
    // Run 2 is checked while run 3 waits for its links, so the timeout is raised
    // first to keep them alive through the checks. The start time lies far
    // enough ahead that the links are still behind it after the checks.
    env.wait_ticks(3);
    env.stop_at_block_newest();
    env.wait_ticks(StopTraffic);
    env.quiesce_links();
    env.rc.set_link_timeout(QuietTimeout);
    set.slice_ticks = 32;
    set.window = 4;
    set.uplinks = 4;
    env.rc.stage_set(set);
    start_time = env.clock.now + QuietLead;
    env.rc.write_start_registers(start_time, ThirdId);
    env.time_interval = 1;
    env.rc.wait_drained();
    start_cycle = env.clock.cycle;
    env.rc.write(RegControl, 32'h1);
    env.check_run_complete();
    env.check_counters();
    env.note_run_base();

    // The commit's window of 3 opens the second slice beside the first, so both
    // wait for link 7 and close by watermark once it is dead
    check_close(0, CLOSE_WATERMARK, 24'h00_0080);
    check_close(1, CLOSE_WATERMARK, 24'h00_0080);
    bw_report::check(env.model.run.close_cycle[0] >= env.model.run.death_cycle[7], $sformatf(
                     "slice 00000100 closed in cycle %0d, before link 7 died in cycle %0d",
                     env.model.run.close_cycle[0], env.model.run.death_cycle[7]));
    bw_report::check(env.model.timeouts[7] == 1, $sformatf("link 7 timed out %0d times",
                                                           env.model.timeouts[7]));

    // Run 3 with link 7 back, and link 5 silent for a while so that depth
    // closes come right before watermark closes
    env.fe[7].silent = 0;
    bw_report::check(env.clock.now + 200 < start_time, $sformatf(
                     "run 2 checks ran until tick %0h, too close to run 3's start at %0h",
                     env.clock.now, start_time));
    env.settle_run_start(start_time, ThirdId, start_cycle, 1);
    foreach (env.fe[l]) env.fe[l].hits_from = start_time - Lead;
    after_start(set, ThirdId, start_time);
    env.wait_ticks(int'(start_time - env.clock.now));
    env.fe[5].silence(start_time + 20 * 32, start_time + 20 * 32 + 200);
    env.wait_ticks(40 * 32);
    env.check_dead_links(24'h00_0000);
    stop_with_traffic();
    check_close(0, CLOSE_WATERMARK, 24'h00_0000);
    run = env.model.run;
    depth_then_watermark = -1;
    for (int k = 1; k <= run.newest && depth_then_watermark < 0; k++)
    if (run.record_reason.exists(k - 1) && run.record_reason[k-1] == CLOSE_DEPTH &&
        run.record_reason.exists(k) && run.record_reason[k] == CLOSE_WATERMARK)
      depth_then_watermark = k;
    bw_report::check(depth_then_watermark > 0, "no watermark close right after a depth close");
    if (depth_then_watermark > 0)
      $display("[%0d] %s: slice %08h closed by watermark after a depth close", env.clock.cycle,
               env.name, run.first_id + depth_then_watermark);

    // Link 7 died once, in run 2 only
    env.rc.read_link_stats(7, stats);
    bw_report::check(stats.timeouts == 1, $sformatf("link 7: SNAP_TIMEOUTS %0d", stats.timeouts));
    env.finish();
  end
endmodule
