// Triggers at the fill and the free of the trigger queue

`timescale 1ps / 1ps

module tb_top_trig_queue_edges;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0000_8000;
  localparam int unsigned Queue = 64;
  localparam int unsigned Stream = 3000;

  bw_tb_harness harness ();

  initial begin
    bw_trig_env env;
    tb_param_set_t set;
    tb_time_t base;
    bit refused;
    int unsigned accepted;
    int unsigned dropped;
    int unsigned after_drop;
    int unsigned in_band;

    env = new("tb_top_trig_queue_edges", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 900_000;
    env.start();

    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 4;
    set.link_mask = 24'h00_00FF;
    set.uplinks = 4;
    set.mode = 1'b1;
    set.trigger_before = 16;
    set.trigger_after = 48;
    env.set_traffic(24'h00_00FF, 20.0, 1.0, 10.0, 1.0);
    env.set_skew(10, 1);
    env.set_trigger_latency(300, refused);
    env.start_run(set, Start, 32'd0);
    env.wait_ticks(400);

    // Fill the queue with triggers whose windows end about 70 ticks ahead, and
    // follow them at once with a trigger in every cycle that TIME leaves free.
    // Each stream trigger has a time of its own, so its event names it.
    base = env.clock.now + 20;
    for (int i = 0; i < Queue; i++) env.timing.schedule(base + tb_time_t'(i / 16), env.clock.cycle);
    for (int i = 0; i < Stream; i++) env.timing.schedule(base + 8 + tb_time_t'(i), env.clock.cycle);
    env.wait_triggers_sent();
    $display("[%0d] %0d triggers sent, the last at %0h", env.clock.cycle, Queue + Stream,
             base + 8 + tb_time_t'(Stream - 1));

    // Let every stream window open and close, then drain
    env.wait_until(base + 8 + tb_time_t'(Stream) + 400);
    env.stop_and_check_events(4000);

    // Check the trigger judged one cycle after the queue filled
    bw_report::check(env.events.triggers.size() == Queue + Stream, $sformatf(
                     "model holds %0d triggers", env.events.triggers.size()));
    bw_report::check(env.events.triggers[Queue-1].outcome == TRIG_ACCEPTED, $sformatf(
                     "trigger %0d (judged %0d): %s, expected accepted",
                     Queue - 1,
                     env.events.triggers[Queue-1].judged,
                     env.events.triggers[Queue-1].outcome.name()
                     ));
    bw_report::check(env.events.triggers[Queue].outcome == TRIG_OVERFLOWED &&
                     env.events.triggers[Queue].judged == env.events.triggers[Queue-1].judged + 1,
                     $sformatf(
                     "trigger %0d (judged %0d): %s, expected dropped one cycle after the fill",
                     Queue,
                     env.events.triggers[Queue].judged,
                     env.events.triggers[Queue].outcome.name()
                     ));

    // Count stream triggers admitted as entries freed, and those judged in the
    // first cycle after a dropped one, which is the cycle an entry freed
    for (int i = Queue; i < Queue + Stream; i++) begin
      bw_trigger trigger;
      bw_trigger previous;
      trigger  = env.events.triggers[i];
      previous = env.events.triggers[i-1];
      if (trigger.outcome == TRIG_OVERFLOWED) begin
        dropped++;
        continue;
      end
      if (trigger.outcome != TRIG_ACCEPTED) continue;
      accepted++;
      if (trigger.by_stream || trigger.overflow_or_ignored) in_band++;
      if (previous.outcome == TRIG_OVERFLOWED) begin
        after_drop++;
        if (after_drop <= 8)
          $display("[%0d] trigger %0d at %0h accepted, judged %0d cycles after dropped trigger %0d",
                   env.clock.cycle, i, trigger.trigger_time, trigger.judged - previous.judged,
                   i - 1);
      end
    end
    $display("[%0d] stream: %0d accepted, %0d dropped, %0d accepted right after a drop, %0d decided from the events",
             env.clock.cycle, accepted, dropped, after_drop, in_band);
    bw_report::check(accepted >= 4 && after_drop >= 4 && dropped >= Stream / 2, $sformatf(
                     "stream: %0d accepted, %0d right after a drop, %0d dropped", accepted,
                     after_drop, dropped));
    env.finish();
  end
endmodule
