// Record dispatch under uplink stress

`timescale 1ps / 1ps

module tb_top_dispatch_stress;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0000_6000;
  localparam int unsigned SliceTicks = 16;
  localparam bit [31:0] FirstId = 32'hFFFF_FF00;

  bw_tb_harness harness ();

  bw_env env;
  bw_dispatch_monitor monitor;

  // Commit a set four slices ahead and wait until it applies
  task automatic commit_ahead(tb_param_set_t set, int unsigned epoch);
    bit [31:0] newest;
    bit accepted;
    int unsigned reason;
    env.rc.stage_set(set);
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + 4, accepted, reason);
    bw_report::check(accepted, $sformatf("commit of %0d uplinks refused with reason %0d",
                                         set.uplinks, reason));
    env.rc.wait_epoch(epoch);
    $display("[%0d] tb_top_dispatch_stress: %0d uplinks from slice %0d", env.clock.cycle,
             set.uplinks, newest + 4);
  endtask

  // Short XOFF pulses on single uplinks
  function automatic void random_xoff(real chance);
    foreach (env.serializer[u]) begin
      env.serializer[u].xoff_chance = chance;
      env.serializer[u].xoff_min = 1;
      env.serializer[u].xoff_max = 6;
    end
  endfunction

  task automatic hold_xoff(bit [3:0] uplinks, int unsigned cycles);
    foreach (env.serializer[u]) env.serializer[u].force_xoff = uplinks[u];
    $display("[%0d] tb_top_dispatch_stress: XOFF held on uplinks %04b for %0d cycles",
             env.clock.cycle, uplinks, cycles);
    env.wait_cycles(cycles);
  endtask

  initial begin
    tb_param_set_t set;
    bit [31:0] newest;
    int unsigned per_uplink[4];

    env = new("tb_top_dispatch_stress", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    monitor = new();
    env.add_hook(monitor);
    env.watchdog_cycles = 1_500_000;
    env.start();

    // Throttle every uplink to one beat in 7.5 cycles with random stalls
    foreach (env.serializer[u]) begin
      env.serializer[u].beats_per_15 = 3;
      env.serializer[u].stall_chance = 0.2;
    end
    random_xoff(0.01);

    // Sparse bursty links, so many slices are empty or hold a few hits
    set = tb_default_set();
    set.slice_ticks = SliceTicks;
    set.window = 4;
    env.set_traffic(24'hFF_FFFF, 4.0, 2.0, 60.0, 2.0);
    env.set_skew(6, 1);
    env.start_run(set, Start, FirstId);
    monitor.clear_worst_latency(env);
    env.wait_ticks(100 * SliceTicks);
    random_xoff(0.001);
    env.wait_ticks(150 * SliceTicks);
    monitor.check_worst_latency(env, "XOFF on single uplinks");

    // Hold every uplink in XOFF, then release them from the highest down
    monitor.clear_worst_latency(env);
    random_xoff(0.0);
    hold_xoff(4'b1111, 2400);
    hold_xoff(4'b0111, 900);
    hold_xoff(4'b0011, 600);
    hold_xoff(4'b0001, 600);
    hold_xoff(4'b0000, 1200);
    monitor.check_worst_latency(env, "every uplink in XOFF");

    // Two uplinks and back to four under traffic and XOFF pulses
    random_xoff(0.002);
    monitor.clear_worst_latency(env);
    set.uplinks = 2;
    commit_ahead(set, 1);
    env.wait_ticks(60 * SliceTicks);
    hold_xoff(4'b0001, 1500);
    hold_xoff(4'b0000, 0);
    set.uplinks = 4;
    commit_ahead(set, 2);
    env.wait_ticks(40 * SliceTicks);
    monitor.check_worst_latency(env, "two uplinks and back");

    // Long XOFF on the lowest uplinks while the others pulse
    monitor.clear_worst_latency(env);
    hold_xoff(4'b0001, 3000);
    hold_xoff(4'b0011, 3000);
    hold_xoff(4'b0000, 0);
    env.wait_ticks(20 * SliceTicks);
    monitor.check_worst_latency(env, "lowest uplinks in XOFF");

    // Move local time 300 ticks behind the links and stop, so that every record ends before
    // its slice's end and counts as zero
    random_xoff(0.0);
    env.time_jump = -300;
    env.wait_ticks(env.time_interval + 4 * SliceTicks);
    monitor.clear_worst_latency(env);
    env.rc.run_stop();
    env.rc.read(RegNewestSlice, newest);
    env.model.stopped_at_newest(int'(newest - env.model.run.first_id));
    env.rc.wait_drained();
    monitor.check_worst_latency(env, "run stop");
    bw_report::check(monitor.zero_records > 0 && monitor.highest_latency == 0,
                     "a record of the stop ended after its slice's end");
    env.check_run_complete();
    env.quiesce_links();
    env.check_counters();
    env.check_pages_returned("after the drain");

    // Judge the uplink of every record and require each case to have come up
    monitor.check_assignment(env);
    foreach (monitor.sent[i]) per_uplink[monitor.sent[i].uplink]++;
    $display("[%0d] tb_top_dispatch_stress: records per uplink %0d %0d %0d %0d", env.clock.cycle,
             per_uplink[0], per_uplink[1], per_uplink[2], per_uplink[3]);
    bw_report::check(per_uplink[0] > 0 && per_uplink[1] > 0 && per_uplink[2] > 0 &&
                     per_uplink[3] > 0, "some uplink carried no record");
    bw_report::check(monitor.judged > 150 && monitor.judged_above_zero > 40 &&
                     monitor.judged_past_xoff > 20, $sformatf(
                     "%0d records judged, %0d above uplink 0, %0d past an uplink in XOFF",
                     monitor.judged, monitor.judged_above_zero, monitor.judged_past_xoff));
    env.finish();
  end
endmodule
