// Event dispatch at a high trigger rate on short slices

`timescale 1ps / 1ps

module tb_top_trig_dispatch;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0300_0000;
  localparam int unsigned SliceTicks = 32;

  bw_tb_harness harness ();

  bw_trig_env env;
  bw_dispatch_monitor monitor;

  // Commit a set three slices ahead and wait until it applies
  task automatic commit_mode(tb_param_set_t set, int unsigned epoch, output int first_slice);
    bit [31:0] newest;
    bit accepted;
    int unsigned reason;
    env.rc.stage_set(set);
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + 3, accepted, reason);
    bw_report::check(accepted, $sformatf("commit to mode %0d refused with reason %0d", set.mode,
                                         reason));
    first_slice = int'(newest + 3 - env.model.run.first_id);
    env.rc.wait_epoch(epoch);
  endtask

  initial begin
    tb_param_set_t set;
    bit refused;
    int first_triggered;
    int first_streaming;

    env = new("tb_top_trig_dispatch", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    monitor = new();
    env.add_hook(monitor);
    env.watchdog_cycles = 1_500_000;
    env.start();

    // Throttled uplinks with short XOFF pulses on single uplinks
    foreach (env.serializer[u]) begin
      env.serializer[u].beats_per_15 = 3;
      env.serializer[u].stall_chance = 0.2;
      env.serializer[u].xoff_chance = 0.002;
      env.serializer[u].xoff_min = 1;
      env.serializer[u].xoff_max = 6;
    end

    // Streaming on every link with a trigger every 8 ticks on average
    set = tb_default_set();
    set.slice_ticks = SliceTicks;
    set.window = 8;
    env.set_traffic(24'hFF_FFFF, 3.0, 1.0, 60.0, 1.0);
    env.set_skew(12, 1);
    env.set_trigger_latency(200, refused);
    env.timing.trigger_chance = 0.12;
    env.timing.delay_min = 20;
    env.timing.delay_max = 150;
    env.start_run(set, Start, 32'h7FFF_FFF8);
    monitor.clear_worst_latency(env);
    env.wait_ticks(40 * SliceTicks);
    monitor.check_worst_latency(env, "streaming with triggers ignored");

    // Triggered mode from a named slice, with the streaming records before it still leaving
    monitor.clear_worst_latency(env);
    set.mode = 1'b1;
    set.trigger_before = 16;
    set.trigger_after = 48;
    commit_mode(set, 1, first_triggered);
    env.wait_ticks(60 * SliceTicks);
    monitor.check_worst_latency(env, "events");

    // Back to streaming
    monitor.clear_worst_latency(env);
    set.mode = 1'b0;
    commit_mode(set, 2, first_streaming);
    env.wait_ticks(20 * SliceTicks);
    monitor.check_worst_latency(env, "events and slices after the switch back");
    env.timing.trigger_chance = 0.0;
    env.stop_and_check_events();
    env.check_no_loss_events();
    env.check_pages_returned("after the drain");
    monitor.check_assignment(env);

    // Each switch at its slice, and enough events to load the handshake
    bw_report::check(env.model.run.seen.exists(first_triggered - 1) &&
                     !env.model.run.seen.exists(first_triggered) &&
                     !env.model.run.seen.exists(first_streaming - 1) &&
                     env.model.run.seen.exists(first_streaming), $sformatf(
                     "slice records around the switches at slices %0d and %0d",
                     first_triggered, first_streaming));
    bw_report::check(env.events.events > 200 && env.events.ignored > 80, $sformatf(
                     "%0d events sent and %0d triggers ignored", env.events.events,
                     env.events.ignored));
    env.finish();
  end
endmodule
