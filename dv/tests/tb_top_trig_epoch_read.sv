// EPOCH after an event whose window starts in the previous epoch

`timescale 1ps / 1ps

module tb_top_trig_epoch_read;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0000_E000;
  localparam bit [23:0] Links = 24'h00_00FF;

  bw_tb_harness harness ();

  initial begin
    bw_trig_env env;
    tb_param_set_t set;
    bit [31:0] newest;
    bit [31:0] epoch;
    bit accepted;
    int unsigned reason;
    bit refused;
    int boundary;
    tb_time_t trigger_time;
    int unsigned found;

    env = new("tb_top_trig_epoch_read", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 600_000;
    env.events.debug_events = 10;
    env.start();

    // Epoch 0: triggered, 64-tick slices, before 100
    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 4;
    set.link_mask = Links;
    set.uplinks = 2;
    set.mode = 1'b1;
    set.trigger_before = 100;
    set.trigger_after = 10;
    env.set_traffic(Links, 20.0, 1.0, 6.0, 1.0);
    env.set_skew(8, 1);
    env.set_trigger_latency(200, refused);
    bw_report::check(!refused, "TRIGGER_LATENCY refused before the run");
    env.start_run(set, Start, 32'd0);
    env.wait_ticks(300);

    // Epoch 1 from slice N: 96-tick slices
    set.slice_ticks = 96;
    env.rc.stage_set(set);
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + 4, accepted, reason);
    bw_report::check(accepted, $sformatf("commit of epoch 1 refused with reason %0d", reason));
    boundary = int'(newest + 4 - env.model.run.first_id);

    // One trigger 5 ticks into slice N, so its window starts 95 ticks inside epoch 0
    trigger_time = env.model.slice_start(boundary) + 5;
    env.wait_until(trigger_time + 40);
    env.send_trigger(trigger_time);
    env.wait_ticks(400);
    env.stop_and_check_events();

    // Check the event
    foreach (env.events.triggers[i]) begin
      bw_trigger trigger;
      trigger = env.events.triggers[i];
      if (trigger.trigger_time != trigger_time) continue;
      found++;
      bw_report::check(trigger.outcome == TRIG_ACCEPTED && trigger.record != null, $sformatf(
                       "trigger at %0h was not sent as an event", trigger_time));
      if (trigger.record == null) continue;
      $display("[%0d] tb_top_trig_epoch_read: event %0d over slices %0d to %0d, H0 %08h",
               env.clock.cycle, trigger.record.items[1], trigger.first_slice,
               trigger.last_slice, trigger.record.items[0]);
      bw_report::check(trigger.first_slice == boundary - 2 && trigger.slice == boundary,
                       $sformatf("window from slice %0d with T in %0d, expected %0d and %0d",
                                 trigger.first_slice, trigger.slice, boundary - 2, boundary));
      bw_report::check(trigger.record.items[0][15:0] == 1, $sformatf(
                       "H0 %08h, expected epoch 1", trigger.record.items[0]));
    end
    bw_report::check(found == 1 && env.events.events == 1, $sformatf(
                     "%0d triggers at %0h and %0d events", found, trigger_time, env.events.events));

    // The event is the newest record, so both halves of EPOCH read 1
    env.rc.read(RegEpoch, epoch);
    $display("[%0d] tb_top_trig_epoch_read: EPOCH %08h", env.clock.cycle, epoch);
    bw_report::check(epoch == 32'h0001_0001, $sformatf("EPOCH %08h, expected 00010001", epoch));
    env.finish();
  end
endmodule
