// Streaming to triggered and back under traffic

`timescale 1ps / 1ps

module tb_top_trig_switch;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0200_0000;

  bw_tb_harness harness ();

  initial begin
    bw_trig_env env;
    tb_param_set_t set;
    bit [31:0] newest;
    bit accepted;
    int unsigned reason;
    bit refused;
    int first_triggered;
    int first_streaming;

    env = new("tb_top_trig_switch", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 1_200_000;
    env.start();

    // Streaming on eight busy links, with triggers throughout
    set = tb_default_set();
    set.slice_ticks = 128;
    set.window = 8;
    set.link_mask = 24'h00_FF00;
    env.set_traffic(24'h00_FF00, 30.0, 1.0, 6.0, 1.0);
    env.set_skew(20, 1);
    env.set_trigger_latency(200, refused);
    env.timing.trigger_chance = 0.02;
    env.timing.delay_min = 20;
    env.timing.delay_max = 150;
    env.start_run(set, Start, 32'hFFFF_FFF0);
    env.wait_ticks(1000);

    // Switch to triggered mode at a named slice
    set.mode = 1'b1;
    set.trigger_before = 40;
    set.trigger_after = 90;
    env.rc.stage_set(set);
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + 3, accepted, reason);
    bw_report::check(accepted, $sformatf("triggered commit refused with reason %0d", reason));
    first_triggered = int'(newest + 3 - env.model.run.first_id);
    env.rc.wait_epoch(1);
    env.wait_ticks(1500);

    // And back to streaming
    set.mode = 1'b0;
    env.rc.stage_set(set);
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + 3, accepted, reason);
    bw_report::check(accepted, $sformatf("streaming commit refused with reason %0d", reason));
    first_streaming = int'(newest + 3 - env.model.run.first_id);
    env.rc.wait_epoch(2);
    env.wait_ticks(1000);
    env.timing.trigger_chance = 0.0;
    env.stop_and_check_events();
    env.check_no_loss_events();

    // Each switch at its slice: records up to it, events in between, records after
    bw_report::check(env.model.run.seen.exists(first_triggered - 1) &&
                     !env.model.run.seen.exists(first_triggered) &&
                     !env.model.run.seen.exists(first_streaming - 1) &&
                     env.model.run.seen.exists(first_streaming), $sformatf(
                     "slice records around the switches at slices %0d and %0d",
                     first_triggered, first_streaming));
    bw_report::check(env.events.events > 10 && env.events.ignored > 10, $sformatf(
                     "%0d events sent and %0d triggers ignored", env.events.events,
                     env.events.ignored));
    env.finish();
  end
endmodule
