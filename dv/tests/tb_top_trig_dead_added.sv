// Event across a commit that adds a dead link

`timescale 1ps / 1ps

module tb_top_trig_dead_added;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0000_C000;
  localparam bit [23:0] FirstMask = 24'h00_0007;
  localparam bit [23:0] SecondMask = 24'h00_000F;
  localparam int unsigned DeadLink = 3;

  bw_tb_harness harness ();

  initial begin
    bw_trig_env env;
    tb_param_set_t set;
    bit [31:0] newest;
    bit accepted;
    int unsigned reason;
    bit refused;
    int boundary;
    tb_time_t trigger_time;
    int unsigned found;

    env = new("tb_top_trig_dead_added", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 600_000;
    env.events.debug_events = 10;
    env.start();

    // Epoch 0: triggered on links 0 to 2, link 3 never sends
    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 4;
    set.link_mask = FirstMask;
    set.uplinks = 2;
    set.mode = 1'b1;
    set.trigger_before = 20;
    set.trigger_after = 100;
    env.set_traffic(FirstMask, 20.0, 1.0, 6.0, 1.0);
    env.set_skew(8, 1);
    env.rc.set_link_timeout(6000);
    env.set_trigger_latency(200, refused);
    bw_report::check(!refused, "TRIGGER_LATENCY refused before the run");
    env.start_run(set, Start, 32'd0);

    // Wait until link 3 is dead
    env.wait_ticks(800);
    env.check_dead_links(~FirstMask);

    // Epoch 1: link 3 back in the mask, six slices ahead
    set.link_mask = SecondMask;
    env.rc.stage_set(set);
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + 6, accepted, reason);
    bw_report::check(accepted, $sformatf("commit of epoch 1 refused with reason %0d", reason));
    boundary = int'(newest + 6 - env.model.run.first_id);

    // One trigger 20 ticks before epoch 1, its window reaching into two slices of epoch 1
    trigger_time = env.model.slice_start(boundary) - 20;
    env.wait_until(trigger_time + 40);
    env.send_trigger(trigger_time);
    env.wait_ticks(600);
    env.check_dead_links(~FirstMask);
    env.stop_and_check_events();

    // Check H5, H7 and T5 of the event
    foreach (env.events.triggers[i]) begin
      bw_trigger trigger;
      bw_record record;
      int trailer;
      trigger = env.events.triggers[i];
      if (trigger.trigger_time != trigger_time) continue;
      found++;
      bw_report::check(trigger.outcome == TRIG_ACCEPTED && trigger.record != null, $sformatf(
                       "trigger at %0h was not sent as an event", trigger_time));
      if (trigger.record == null) continue;
      record = trigger.record;
      trailer = record.items.size() - TbTrailerItems;
      $display("[%0d] tb_top_trig_dead_added: event %0d over slices %0d to %0d, H0 %08h H5 %08h H7 %08h T5 %08h",
               env.clock.cycle, record.items[1], trigger.first_slice, trigger.last_slice,
               record.items[0], record.items[5], record.items[7], record.items[trailer+5]);
      bw_report::check(trigger.first_slice == boundary - 1 && trigger.last_slice == boundary + 1,
                       $sformatf("window over slices %0d to %0d, expected %0d to %0d",
                                 trigger.first_slice, trigger.last_slice, boundary - 1,
                                 boundary + 1));
      bw_report::check(record.items[0][15:0] == 0, $sformatf("H0 %08h, expected epoch 0",
                                                             record.items[0]));
      bw_report::check(record.items[5] == 32'(FirstMask), $sformatf("H5 %08h, expected %06h",
                                                                    record.items[5], FirstMask));
      bw_report::check(record.items[7] == 32'h8 && record.items[trailer+5] == 32'h8, $sformatf(
                       "H7 %08h and T5 %08h, expected link %0d dead", record.items[7],
                       record.items[trailer+5], DeadLink));
    end
    bw_report::check(found == 1, $sformatf("%0d triggers at %0h", found, trigger_time));
    env.finish();
  end
endmodule
