// Event windows: run edges, overlaps, empty windows, short slices, streaming epochs

`timescale 1ps / 1ps

module tb_top_trig_windows;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0031_0000;

  bw_tb_harness harness ();

  bw_trig_env env;

  // Commit a set a few slices ahead and wait until it applies
  task automatic commit_ahead(tb_param_set_t set, int unsigned epoch);
    bit [31:0] newest;
    bit accepted;
    int unsigned reason;
    env.rc.stage_set(set);
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + 3, accepted, reason);
    bw_report::check(accepted, $sformatf("commit of epoch %0d refused with reason %0d", epoch,
                                         reason));
    env.rc.wait_epoch(epoch);
  endtask

  function automatic bw_trigger trigger_at(tb_time_t trigger_time);
    foreach (env.events.triggers[i])
    if (env.events.triggers[i].trigger_time == trigger_time) return env.events.triggers[i];
    bw_report::error($sformatf("no trigger was sent at %0h", trigger_time));
    return null;
  endfunction

  function automatic bit [31:0] item(bw_trigger trigger, int position);
    if (trigger == null || trigger.record == null) return 32'hFFFF_FFFF;
    if (position < 0) position += trigger.record.items.size();
    return trigger.record.items[position];
  endfunction

  initial begin
    tb_param_set_t set;
    tb_time_t first_tick;
    tb_time_t overlap;
    tb_time_t quiet_from;
    tb_time_t short_trigger;
    tb_time_t streaming_trigger;
    tb_time_t last_tick;
    bit [31:0] newest;
    bit refused;
    bw_trigger trigger;

    env = new("tb_top_trig_windows", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 900_000;
    env.events.debug_events = 12;
    env.start();

    // Triggered from the start: 64-tick slices, before 16, after 48
    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 4;
    set.link_mask = 24'h00_000F;
    set.uplinks = 2;
    set.mode = 1'b1;
    set.trigger_before = 16;
    set.trigger_after = 48;
    env.set_traffic(24'h00_000F, 20.0, 1.0, 10.0, 1.0);
    env.set_skew(10, 1);
    env.set_trigger_latency(200, refused);
    bw_report::check(!refused, "TRIGGER_LATENCY refused before the run");
    env.start_run(set, Start, 32'd500);

    // Trigger at the first tick of the run
    first_tick = Start;
    env.send_trigger(first_tick);

    // Three overlapping windows, 10 ticks apart
    env.wait_ticks(300);
    overlap = env.clock.now - 100;
    env.timing.schedule(overlap, env.clock.cycle);
    env.timing.schedule(overlap + 10, env.clock.cycle);
    env.timing.schedule(overlap + 20, env.clock.cycle);
    env.wait_triggers_sent();

    // A late trigger, 230 ticks old against a latency of 200
    env.wait_ticks(200);
    env.send_trigger(env.clock.now - 230);

    // Stop hits for 400 ticks from 20 ticks into a slice, with triggers in the gap
    env.wait_ticks(100);
    quiet_from = env.model.slice_start(env.model.slice_of(env.clock.now) + 1) + 20;
    env.wait_until(quiet_from);
    foreach (env.fe[l]) env.fe[l].quiet = 1;
    env.wait_until(quiet_from + 60);
    env.send_trigger(quiet_from + 40);
    env.wait_until(quiet_from + 300);
    env.send_trigger(quiet_from + 250);
    env.wait_until(quiet_from + 400);
    foreach (env.fe[l]) env.fe[l].quiet = 0;

    // Switch to 16-tick slices, so that a window covers whole slices
    set.slice_ticks = 16;
    commit_ahead(set, 1);
    short_trigger = env.model.run.epoch_start[1] + 120;
    env.wait_until(short_trigger + 80);
    env.send_trigger(short_trigger);

    // A streaming epoch, with a trigger that must be ignored
    set.slice_ticks = 64;
    set.mode = 1'b0;
    commit_ahead(set, 2);
    streaming_trigger = env.model.run.epoch_start[2] + 60;
    env.wait_until(streaming_trigger + 40);
    env.send_trigger(streaming_trigger);

    // Back to triggered mode, then a trigger at the last tick of the run
    set.mode = 1'b1;
    commit_ahead(set, 3);
    env.wait_until(env.model.run.epoch_start[3] + 300);
    env.quiesce_links();
    env.rc.read(RegNewestSlice, newest);
    bw_report::check(newest == env.model.run.first_id + env.model.run.newest, $sformatf(
                     "NEWEST_SLICE %0d, model %0d", newest,
                     env.model.run.first_id + env.model.run.newest));
    last_tick = env.model.slice_start(int'(newest - env.model.run.first_id) + 1) - 1;
    env.send_trigger(last_tick);
    env.wait_cycles(200);
    env.rc.run_stop();
    env.rc.wait_drained();
    env.events.check_run_end();
    env.check_slices_complete();
    env.check_link_outcomes();
    env.check_trigger_counters();

    // First tick: clipped at the run start
    trigger = trigger_at(first_tick);
    bw_report::check(item(trigger, 2) == Start[31:0] && item(trigger, 4)[20:8] == 49 &&
                     item(trigger, -TbTrailerItems)[4], $sformatf(
                     "first-tick event: H2 %08h H4 %08h T0 %08h",
                     item(trigger, 2), item(trigger, 4), item(trigger, -TbTrailerItems)));

    // Overlaps: hits in two and in three events
    $display("[%0d] hits in two or more events %0d, in three %0d", env.clock.cycle,
             env.events.hits_in_events(2), env.events.hits_in_events(3));
    bw_report::check(env.events.hits_in_events(3) != 0, "no hit was sent in three events");
    bw_report::check(env.events.hits_in_events(2) > env.events.hits_in_events(3),
                     "no hit was sent in exactly two events");

    // Empty windows: blocks without hits, then no blocks at all
    trigger = trigger_at(quiet_from + 40);
    bw_report::check(item(trigger, 1 - TbTrailerItems) == 0 && item(trigger, 6) != 0, $sformatf(
                     "event in the gap after hits: T1 %0d, H6 %08h",
                     item(trigger, 1 - TbTrailerItems), item(trigger, 6)));
    trigger = trigger_at(quiet_from + 250);
    bw_report::check(item(trigger, 1 - TbTrailerItems) == 0 && item(trigger, 6) == 0, $sformatf(
                     "event inside the gap: T1 %0d, H6 %08h",
                     item(trigger, 1 - TbTrailerItems), item(trigger, 6)));

    // Short slices: the window covers at least two whole slices
    trigger = trigger_at(short_trigger);
    bw_report::check(trigger != null && trigger.last_slice - trigger.first_slice >= 3, $sformatf(
                     "16-tick event covers slices %0d to %0d", trigger.first_slice,
                     trigger.last_slice));

    // Streaming epoch: ignored
    trigger = trigger_at(streaming_trigger);
    bw_report::check(trigger != null && trigger.outcome == TRIG_IGNORED,
                     "trigger in a streaming epoch was not ignored");

    // Last tick: clipped at the last slice, closed by run stop
    trigger = trigger_at(last_tick);
    bw_report::check(
        item(trigger, 4)[20:8] == 17 && item(trigger, -TbTrailerItems)[4:3] == 2'b11, $sformatf(
        "last-tick event: H4 %08h T0 %08h", item(trigger, 4), item(trigger, -TbTrailerItems)));
    env.finish();
  end
endmodule
