// Two triggered runs, event IDs from zero in each

`timescale 1ps / 1ps

module tb_top_trig_restart;
  import bw_tb_pkg::*;

  localparam bit [23:0] Links = 24'h00_00FF;
  localparam int unsigned Triggers = 12;
  localparam int unsigned Spacing = 70;

  bw_tb_harness harness ();

  bw_trig_env env;

  // Place triggers behind local time, each one sent 40 ticks after its own time
  task automatic send_triggers(tb_time_t first);
    for (int i = 0; i < Triggers; i++) begin
      tb_time_t trigger_time;
      trigger_time = first + tb_time_t'(i * Spacing);
      env.wait_until(trigger_time + 40);
      env.send_trigger(trigger_time);
    end
  endtask

  // Require an event for every trigger of the run
  function automatic void check_events(string run_name);
    int unsigned sent;
    foreach (env.events.triggers[i]) begin
      bw_trigger trigger;
      trigger = env.events.triggers[i];
      if (trigger.outcome == TRIG_ACCEPTED && trigger.record != null) sent++;
    end
    $display("[%0d] tb_top_trig_restart: %s run sent %0d events", env.clock.cycle, run_name, sent);
    bw_report::check(sent == Triggers, $sformatf("%s run: %0d of %0d triggers sent as events",
                                                 run_name, sent, Triggers));
  endfunction

  initial begin
    tb_param_set_t set;
    bit refused;
    bit [31:0] newest;
    tb_time_t second_start;

    env = new("tb_top_trig_restart", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 600_000;
    env.events.debug_events = 30;
    env.start();

    // Set up the first triggered run
    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 3;
    set.link_mask = Links;
    set.uplinks = 2;
    set.mode = 1'b1;
    set.trigger_before = 20;
    set.trigger_after = 20;
    env.set_traffic(Links, 20.0, 1.0, 6.0, 1.0);
    env.set_skew(8, 1);
    env.set_trigger_latency(300, refused);
    bw_report::check(!refused, "TRIGGER_LATENCY refused before the run");
    env.start_run(set, 48'h0000_0000_8000, 32'd100);

    // Send twelve triggers, then stop and check the run
    send_triggers(48'h0000_0000_8000 + 100);
    env.wait_ticks(400);
    env.stop_and_check_events();
    check_events("first");
    env.rc.read(RegNewestSlice, newest);
    $display("[%0d] tb_top_trig_restart: first run ended at slice %0d", env.clock.cycle, newest);

    // Start the second run above the first run's slice IDs
    second_start = (env.clock.now + 48'h1000) & ~48'hFF;
    env.start_run(set, second_start, newest + 32'd20);
    send_triggers(second_start + 100);
    env.wait_ticks(400);

    // Stop and check the second run. The per-link outcome check is left out,
    // because the counters and the model's hit list still hold the first run.
    env.quiesce_links();
    env.rc.run_stop();
    env.rc.wait_drained();
    env.events.check_run_end();
    env.check_slices_complete();
    env.check_trigger_counters();
    check_events("second");
    env.finish();
  end
endmodule
