// Highest sustained trigger rate at full load

`timescale 1ps / 1ps

module tb_top_trig_rate;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0000_4000;
  localparam int unsigned SliceTicks = 512;
  localparam int unsigned Delay = 100;
  localparam int unsigned SaturatingPeriod = 16;
  localparam int unsigned WarmTicks = 2 * SliceTicks;
  localparam int unsigned MeasureTicks = 6 * SliceTicks;
  localparam int unsigned ConfirmTicks = 6 * SliceTicks;
  localparam real ConfirmShare = 0.9;

  bw_tb_harness harness ();

  bw_trig_env env;

  // Send one trigger Delay ticks behind local time every period, for a span of ticks
  task automatic send_periodic(real period, int unsigned span);
    real next;
    tb_time_t stop;
    next = real'(env.clock.now);
    stop = env.clock.now + span;
    while (env.clock.now < stop) begin
      env.wait_until(tb_time_t'(longint'(next)));
      env.timing.schedule(env.clock.now - Delay, env.clock.cycle);
      next += period;
    end
  endtask

  // Count triggers judged in a span of cycles, by outcome
  function automatic void count_judged(longint unsigned first, longint unsigned last,
                                       output int unsigned accepted,
                                       output int unsigned overflowed);
    accepted   = 0;
    overflowed = 0;
    foreach (env.events.triggers[i]) begin
      bw_trigger trigger;
      trigger = env.events.triggers[i];
      if (trigger.judged < first || trigger.judged > last) continue;
      if (trigger.outcome == TRIG_ACCEPTED) accepted++;
      if (trigger.outcome == TRIG_OVERFLOWED) overflowed++;
    end
  endfunction

  initial begin
    tb_param_set_t set;
    bit refused;
    longint unsigned measure_first;
    longint unsigned measure_last;
    longint unsigned confirm_first;
    longint unsigned confirm_last;
    int unsigned accepted;
    int unsigned overflowed;
    int unsigned confirm_accepted;
    int unsigned confirm_overflowed;
    real rate;
    real confirm_period;
    int unsigned polls;
    bit settled;

    env = new("tb_top_trig_rate", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 3_000_000;
    env.progress_cycles = 50_000;
    env.start();

    // Full load on 24 links, 512-tick slices, before 16, after 48, four uplinks
    set = tb_default_set();
    set.slice_ticks = SliceTicks;
    set.window = 4;
    set.uplinks = 4;
    set.mode = 1'b1;
    set.trigger_before = 16;
    set.trigger_after = 48;
    set.high = 7000;
    set.low = 5000;
    env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
    env.set_skew(20, 1);
    foreach (env.fe[l]) begin
      env.fe[l].burst_words   = 40;
      env.fe[l].frame_timeout = 16;
    end
    env.set_trigger_latency(400, refused);
    env.start_run(set, Start, 32'd0);
    env.wait_ticks(2 * SliceTicks);

    // Keep the queue full, then count the triggers it still admits
    $display("[%0d] saturating at one trigger every %0d ticks", env.clock.cycle, SaturatingPeriod);
    send_periodic(real'(SaturatingPeriod), WarmTicks);
    measure_first = env.clock.cycle;
    send_periodic(real'(SaturatingPeriod), MeasureTicks);
    measure_last = env.clock.cycle;
    env.wait_triggers_sent();

    // Drain every admitted trigger
    polls = 0;
    settled = 0;
    do begin
      bit pending;
      bit awaited;
      env.wait_ticks(64);
      env.events.resolve_pending();
      pending = 0;
      awaited = 0;
      foreach (env.events.triggers[i]) begin
        if (env.events.triggers[i].outcome == TRIG_PENDING) pending = 1;
        if (env.events.triggers[i].outcome == TRIG_ACCEPTED && env.events.triggers[i].record == null)
          awaited = 1;
      end
      if (!pending && !awaited) break;

      // Send one more trigger once every admitted event has arrived, because the
      // model can decide the last saturating triggers only from the event after them.
      if (pending && !awaited && !settled) begin
        $display("[%0d] sending one trigger to settle the last saturating ones", env.clock.cycle);
        env.timing.schedule(env.clock.now - Delay, env.clock.cycle);
        settled = 1;
      end
      polls++;
    end while (polls < 400);
    bw_report::check(polls < 400, "the trigger queue did not drain");
    $display("[%0d] queue drained", env.clock.cycle);
    count_judged(measure_first, measure_last, accepted, overflowed);
    rate = real'(accepted) / real'(MeasureTicks);
    bw_report::check(overflowed != 0 && accepted != 0, $sformatf(
                     "saturation: %0d admitted and %0d dropped, the queue never filled",
                     accepted, overflowed));
    $display("[%0d] saturated: %0d triggers admitted and %0d dropped in %0d ticks",
             env.clock.cycle, accepted, overflowed, MeasureTicks);
    if (accepted == 0) rate = 1.0 / real'(SaturatingPeriod);

    // Run below the measured rate and require no overflow
    confirm_period = 1.0 / (ConfirmShare * rate);
    $display("[%0d] checking one trigger every %0.1f ticks", env.clock.cycle, confirm_period);
    confirm_first = env.clock.cycle;
    send_periodic(confirm_period, ConfirmTicks);
    confirm_last = env.clock.cycle;
    env.wait_triggers_sent();
    env.wait_ticks(4 * SliceTicks);
    env.stop_and_check_events(4000);
    count_judged(confirm_first, confirm_last, confirm_accepted, confirm_overflowed);
    bw_report::check(confirm_overflowed == 0 && confirm_accepted != 0, $sformatf(
                     "at %0.0f%% of the sustained rate %0d of %0d triggers overflowed",
                     100.0 * ConfirmShare, confirm_overflowed,
                     confirm_accepted + confirm_overflowed));

    $display("trigger rate: %0.5f per tick (%0.1f kHz, one every %0.1f ticks) sustained with the queue full",
             rate, rate * 40.0e3, 1.0 / rate);
    $display("trigger rate: %0d of %0d triggers overflowed at %0.0f%% of it (one every %0.1f ticks)",
             confirm_overflowed, confirm_accepted + confirm_overflowed, 100.0 * ConfirmShare,
             confirm_period);
    env.events.report_rate(4);
    env.finish();
  end
endmodule
