// Full load with a silent link while a triggered commit is armed far ahead

`timescale 1ps / 1ps

module tb_top_dead_trig_armed;
  import bw_tb_pkg::*;

  localparam int unsigned SilentLink = 23;
  localparam int unsigned SmallestTimeout = 26_524;
  localparam int unsigned TargetSlices = 40;
  localparam int unsigned SilenceSlice = 12;
  localparam int unsigned TriggeredSlices = 12;
  localparam tb_time_t StartTime = 48'h0000_0C00_0000;

  bw_tb_harness harness ();

  initial begin
    bw_trig_env env;
    tb_param_set_t set;
    tb_param_set_t triggered;
    tb_time_t silence_tick;
    bit accepted;
    bit refused;
    int unsigned reason;
    int target;
    int unsigned live_limit;
    int unsigned silent_limit;
    int unsigned live_over;
    int unsigned silent_over;
    int unsigned waiting;
    int unsigned waiting_early;
    longint live_worst;
    longint silent_worst;
    bw_run_info run;

    env = new("tb_top_dead_trig_armed", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 1_800_000;
    env.start();

    // Drive every link at one word per tick with up to 40 us of skew
    set = tb_default_set();
    env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
    env.set_skew(1600, 4);
    foreach (env.fe[l]) begin
      env.fe[l].full_rate = 1;
      env.fe[l].burst_words = 40;
    end
    env.rc.set_link_timeout(SmallestTimeout);
    env.set_trigger_latency(200, refused);
    bw_report::check(!refused, "TRIGGER_LATENCY write refused before the run");
    env.timing.trigger_chance = 0.005;
    env.timing.delay_min = 20;
    env.timing.delay_max = 150;
    silence_tick = StartTime + tb_time_t'(SilenceSlice) * set.slice_ticks +
        env.fe[SilentLink].latency;
    env.fe[SilentLink].silence(silence_tick);
    $display("[%0d] link %0d lags %0d ticks and falls silent at local tick %0h", env.clock.cycle,
             SilentLink, env.fe[SilentLink].latency, silence_tick);
    env.start_run(set, StartTime, 32'd0);

    // Arm the switch to triggered mode far ahead, with room for the held slices
    triggered = set;
    triggered.mode = 1'b1;
    triggered.trigger_before = 16;
    triggered.trigger_after = 48;
    triggered.low = 5000;
    triggered.high = 7000;
    env.rc.stage_set(triggered);
    env.rc.commit_at_slice(TargetSlices, accepted, reason);
    bw_report::check(accepted, $sformatf("triggered commit refused with reason %0d", reason));
    target = TargetSlices;

    // Stream up to the switch, then run triggered, then drain
    env.rc.wait_epoch(1, 100_000);
    env.wait_ticks(TriggeredSlices * set.slice_ticks);
    env.timing.trigger_chance = 0.0;
    env.stop_and_check_events();
    env.check_no_loss_events();
    run = env.model.run;

    // Judge every streaming slice before the switch under its latency clause
    live_limit = (set.window + 4) * set.slice_ticks;
    silent_limit = SmallestTimeout / 15 + set.slice_ticks;
    live_worst = -1;
    silent_worst = -1;
    foreach (run.record_latency[k]) begin
      longint latency;
      bit waited;
      if (k >= target || run.closed_by_stop.exists(k)) continue;
      latency = run.record_latency[k];
      waited = !run.link_passed_any[SilentLink] ||
          run.link_time[SilentLink] < env.model.slice_end(k);
      if (!waited) begin
        if (latency > live_worst) live_worst = latency;
        if (latency > live_limit) live_over++;
        continue;
      end
      if (latency > silent_worst) silent_worst = latency;
      if (latency > silent_limit) begin
        silent_over++;
        if (silent_over <= 8)
          $display("[%0d] slice %0d: %0d ticks with link %0d silent, closed by %s at cycle %0d, %s, record from cycle %0d to %0d",
                   env.clock.cycle, run.first_id + k, latency, SilentLink,
                   run.close_reason[k].name(), run.close_cycle[k],
                   run.record_early[k] ? "early" : "after the close", run.record_first[k],
                   run.record_last[k]);
      end
      waiting++;
      if (run.record_early[k]) waiting_early++;
    end
    $display("[%0d] every link live: worst %0d ticks, limit %0d, %0d over", env.clock.cycle,
             live_worst, live_limit, live_over);
    $display("[%0d] link %0d silent: worst %0d ticks, limit %0d, %0d over, %0d slices it had not passed, %0d of them early",
             env.clock.cycle, SilentLink, silent_worst, silent_limit, silent_over, waiting,
             waiting_early);
    bw_report::check(live_over == 0 && silent_over == 0, $sformatf(
                     "%0d slices over the all-live clause and %0d over the silent-link clause",
                     live_over, silent_over));
    bw_report::check(waiting != 0 && waiting_early != 0, $sformatf(
                     "%0d slices that the silent link had not passed, %0d dispatched early",
                     waiting, waiting_early));
    bw_report::check(env.model.timeouts[SilentLink] == 1, $sformatf(
                     "link %0d timed out %0d times", SilentLink, env.model.timeouts[SilentLink]));
    bw_report::check(env.events.events != 0, "no event was sent after the switch");
    env.finish();
  end
endmodule
