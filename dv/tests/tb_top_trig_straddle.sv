// Windows across slice and epoch boundaries, and a later epoch with a larger before

`timescale 1ps / 1ps

module tb_top_trig_straddle;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0000_A000;

  bw_tb_harness harness ();

  initial begin
    bw_trig_env env;
    tb_param_set_t set;
    bit [31:0] newest;
    bit accepted;
    int unsigned reason;
    bit refused;
    int boundary;
    tb_time_t boundary_time;
    tb_time_t forward;
    tb_time_t backward;

    env = new("tb_top_trig_straddle", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 600_000;
    env.events.debug_events = 20;
    env.start();

    // Epoch A: triggered, 64-tick slices, before 16
    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 4;
    set.link_mask = 24'h00_000F;
    set.uplinks = 2;
    set.mode = 1'b1;
    set.trigger_before = 16;
    set.trigger_after = 48;
    env.set_traffic(24'h00_000F, 30.0, 1.0, 5.0, 1.0);
    env.set_skew(10, 1);
    env.set_trigger_latency(200, refused);
    env.start_run(set, Start, 32'd7000);
    env.wait_ticks(300);

    // Epoch B from slice N: 32-tick slices, before 200
    set.slice_ticks = 32;
    set.trigger_before = 200;
    env.rc.stage_set(set);
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + 3, accepted, reason);
    bw_report::check(accepted, $sformatf("commit of epoch B refused with reason %0d", reason));
    boundary = int'(newest + 3 - env.model.run.first_id);
    boundary_time = env.model.slice_start(boundary);

    // A trigger of epoch A whose window runs into slices N and N+1 of epoch B
    forward = boundary_time - 5;
    env.wait_until(boundary_time + 60);
    env.send_trigger(forward);

    // A trigger of epoch B whose window reaches back into slices N-1 and N-2 of
    // epoch A, sent once the horizon has passed the end of N-1 plus A's before
    backward = boundary_time + 100;
    env.wait_until(boundary_time + 280);
    env.send_trigger(backward);
    env.wait_ticks(600);
    env.stop_and_check_events();

    // Check the slices each window covered
    foreach (env.events.triggers[i]) begin
      bw_trigger trigger;
      trigger = env.events.triggers[i];
      if (trigger.trigger_time == forward)
        bw_report::check(trigger.record != null && trigger.first_slice == boundary - 1 &&
                         trigger.last_slice == boundary + 1 && !trigger.clipped, $sformatf(
                         "forward window: slices %0d to %0d", trigger.first_slice,
                         trigger.last_slice));
      if (trigger.trigger_time == backward) begin
        bw_report::check(trigger.record != null && trigger.first_slice == boundary - 2 &&
                         trigger.slice == boundary + 3 && !trigger.clipped, $sformatf(
                         "backward window: slices %0d to %0d", trigger.first_slice,
                         trigger.last_slice));
        if (trigger.record != null)
          bw_report::check(trigger.record.items[0][15:0] == 1 &&
                           trigger.record.items[3][25:16] == 200, "backward event is not epoch B's");
      end
    end
    env.finish();
  end
endmodule
