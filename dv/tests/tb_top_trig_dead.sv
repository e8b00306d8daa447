// Events over slices that close with a dead link

`timescale 1ps / 1ps

module tb_top_trig_dead;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0750_0000;
  localparam int unsigned SilentLink = 3;
  localparam bit [23:0] Links = 24'h00_00FF;

  bw_tb_harness harness ();

  initial begin
    bw_trig_env env;
    tb_param_set_t set;
    tb_link_stats_t stats;
    tb_time_t silent_from;
    tb_time_t silent_until;
    bit refused;
    int unsigned dead_events;
    int unsigned live_events;

    env = new("tb_top_trig_dead", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 700_000;
    env.start();

    // A window longer than the timeout, so that only the timeout lets slices close
    set = tb_default_set();
    set.slice_ticks = 128;
    set.window = 16;
    set.link_mask = Links;
    set.uplinks = 2;
    set.mode = 1'b1;
    set.trigger_before = 40;
    set.trigger_after = 90;
    env.set_traffic(Links, 20.0, 1.0, 10.0, 1.0);
    env.set_skew(20, 1);
    env.rc.set_link_timeout(24_000);
    env.set_trigger_latency(200, refused);
    bw_report::check(!refused, "TRIGGER_LATENCY refused before the run");
    env.timing.trigger_chance = 0.01;
    env.timing.delay_min = 20;
    env.timing.delay_max = 150;
    env.start_run(set, Start, 32'd900);

    // Silence one link for 3,000 ticks from tick 1,000 of the run. The links
    // outside the mask send nothing, so they are dead throughout.
    silent_from  = env.clock.now + 1000;
    silent_until = silent_from + 3000;
    env.fe[SilentLink].silence(silent_from, silent_until);
    env.wait_ticks(1000 + 1800);
    env.check_dead_links(~Links | 24'h1 << SilentLink);

    // Run past its return and the close that readmits it
    env.wait_ticks(1200 + 1500);
    env.check_dead_links(~Links);
    env.wait_ticks(1000);
    env.timing.trigger_chance = 0.0;
    env.stop_and_check_events();
    env.check_no_loss_events();

    // Events before, during and after the silence
    foreach (env.events.triggers[i]) begin
      bw_trigger trigger;
      trigger = env.events.triggers[i];
      if (trigger.outcome != TRIG_ACCEPTED || trigger.record == null) continue;
      if (trigger.record.items[7][SilentLink]) dead_events++;
      else live_events++;
    end
    $display(
        "[%0d] %0d events with link %0d dead at a covered close (%0d where the model requires it), %0d without",
        env.clock.cycle, dead_events, SilentLink, env.events.events_dead_required, live_events);
    bw_report::check(
        dead_events >= 5 && live_events >= 20 &&
                     env.events.events_with_dead == dead_events &&
                     env.events.events_dead_required >= 5,
        $sformatf(
        "%0d events with a dead link, %0d required, and %0d without",
        dead_events,
        env.events.events_dead_required,
        live_events
        ));
    env.rc.read_link_stats(SilentLink, stats);
    bw_report::check(stats.timeouts == 1 && stats.placed > 0, $sformatf(
                     "link %0d: %0d timeouts, %0d placed", SilentLink, stats.timeouts, stats.placed
                     ));
    env.finish();
  end
endmodule
