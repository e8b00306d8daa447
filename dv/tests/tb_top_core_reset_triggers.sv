// Core reset in a triggered run with triggers pending

`timescale 1ps / 1ps

module tb_top_core_reset_triggers;
  import bw_tb_pkg::*;

  localparam int unsigned Pending = 40;

  bw_tb_harness harness ();

  bw_trig_env env;

  // Expect every trigger counter to read zero
  task automatic expect_trigger_counters_clear();
    bit [31:0] value;
    for (int i = 0; i < 4; i++) begin
      env.rc.read(RegTrigAccepted + 12'(4 * i), value);
      bw_report::check(
          value == 0, $sformatf(
          "trigger counter %03h reads %0d after core reset", RegTrigAccepted + 12'(4 * i), value));
    end
  endtask

  task automatic start_triggered(bit [31:0] first_id);
    tb_param_set_t set;
    bit refused;
    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 4;
    set.link_mask = 24'h00_00FF;
    set.mode = 1'b1;
    set.trigger_before = 16;
    set.trigger_after = 48;
    env.set_trigger_latency(300, refused);
    bw_report::check(!refused, "TRIGGER_LATENCY refused before the run");
    env.start_run(set, env.clock.now + 200, first_id);
    env.wait_ticks(400);
  endtask

  // Expect no receiver error on any link, since the front ends inject none
  task automatic expect_no_receiver_errors();
    tb_link_stats_t stats;
    for (int l = 0; l < 24; l++) begin
      env.rc.read_link_stats(l, stats);
      bw_report::check(
          stats.timestamp_errors == env.mirror[l].timestamp_errors &&
                       stats.lock_losses == env.mirror[l].lock_losses &&
                       stats.timestamp_errors == 0 && stats.lock_losses == 0,
          $sformatf(
          "link %0d: %0d timestamp errors and %0d lock losses, expected none (mirror %0d and %0d)",
          l,
          stats.timestamp_errors,
          stats.lock_losses,
          env.mirror[l].timestamp_errors,
          env.mirror[l].lock_losses
          ));
    end
  endtask

  initial begin
    tb_time_t base;
    int unsigned pending;

    env = new("tb_top_core_reset_triggers", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 600_000;
    env.start();

    // Set the traffic once for both runs. A skew drawn again while the links send
    // would move a front end's clock back inside an open frame and break its offsets.
    env.set_traffic(24'h00_00FF, 20.0, 1.0, 10.0, 1.0);
    env.set_skew(10, 1);

    // Queue triggers whose windows end ahead of local time, then reset the core
    start_triggered(32'd0);
    base = env.clock.now - 8;
    for (int i = 0; i < Pending; i++)
    env.timing.schedule(base + tb_time_t'(i / 8), env.clock.cycle);
    env.wait_triggers_sent();
    pending = 0;
    foreach (env.events.triggers[i]) if (env.events.triggers[i].record == null) pending++;
    $display("[%0d] %0d of %0d triggers without an event at the reset", env.clock.cycle, pending,
             env.events.triggers.size());
    bw_report::check(pending != 0, "no trigger was pending at the reset");
    env.core_reset(300);

    // Pending triggers are dropped uncounted and the counters are clear
    env.wait_ticks(200);
    expect_trigger_counters_clear();
    env.check_pages_idle();

    // A new triggered run accounts for every trigger and hit
    start_triggered(32'd500);
    env.send_trigger(env.clock.now - 100);
    env.wait_ticks(200);
    env.send_trigger(env.clock.now - 100);
    env.wait_ticks(400);
    env.stop_and_check_events();
    expect_no_receiver_errors();
    bw_report::check(env.events.accepted == 2, $sformatf(
                     "model: %0d triggers accepted", env.events.accepted));
    env.finish();
  end
endmodule
