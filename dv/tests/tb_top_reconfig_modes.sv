// Twenty random commits of all six staged fields under full load

`timescale 1ps / 1ps

// Draws from a generator of the test's own, so that every simulator draws the same schedule
// from the same seed
class bw_schedule_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed;
  endfunction

  function longint unsigned next();
    longint unsigned mixed;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    mixed = state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    return mixed ^ (mixed >> 31);
  endfunction

  // Draw in [low, high]
  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + int'(next() % longint'(high - low + 1));
  endfunction

  // Draw true with a chance given in thousandths
  function bit chance(int unsigned permille);
    return next() % 1000 < permille;
  endfunction
endclass

module tb_top_reconfig_modes;
  import bw_tb_pkg::*;

  localparam int unsigned Latency = 200;
  localparam int unsigned Commits = 20;
  localparam int unsigned Spares = 5;

  typedef struct {
    int unsigned wait_ticks;
    int unsigned ahead;
    tb_param_set_t set;
  } step_t;

  bw_tb_harness harness ();

  // Deepest window the validation checks allow for a set, zero if none
  function automatic int unsigned deepest(tb_param_set_t set);
    int unsigned links;
    int unsigned pages;
    int unsigned held;
    links = $countones(set.link_mask);
    pages = links * (set.slice_ticks / 16 + 1);
    held  = set.mode ? (Latency + set.trigger_before + set.trigger_after) / set.slice_ticks + 2 : 0;
    for (int unsigned depth = 16; depth >= 1; depth--)
    if (depth * pages + 16 < set.low && (depth + held) * pages + 16 < set.low &&
        depth + set.uplinks + held <= 32)
      return depth;
    return 0;
  endfunction

  // Draw every step of the schedule: the wait, the distance to the target and the set
  function automatic void draw_schedule(longint unsigned seed, ref step_t schedule[$]);
    bw_schedule_rng rng;
    int unsigned lengths[3];
    lengths = '{128, 256, 512};
    rng = new(seed);
    for (int unsigned index = 0; index < Commits + Spares; index++) begin
      step_t step;
      int unsigned depth;
      step.wait_ticks = rng.range(100, 400);
      step.set = tb_default_set();
      step.set.slice_ticks = lengths[rng.range(0, 2)];
      if (rng.chance(300)) step.set.link_mask[rng.range(0, 23)] = 1'b0;
      if (rng.chance(200)) step.set.link_mask[rng.range(0, 23)] = 1'b0;
      step.set.mode = rng.chance(500);
      if (step.set.mode) begin
        step.set.trigger_before = rng.range(0, 200);
        step.set.trigger_after  = rng.range(0, 200);
      end
      step.set.uplinks = rng.chance(250) ? 2 : 4;
      step.set.policy = rng.chance(500);
      depth = deepest(step.set);
      step.set.window = rng.range(depth > 2 ? 2 : 1, depth);
      step.ahead = rng.range(2, 4);
      schedule.push_back(step);
    end
  endfunction

  initial begin
    bw_trig_env env;
    tb_param_set_t set;
    tb_param_set_t current;
    step_t schedule[$];
    longint unsigned seed;
    bit [31:0] newest;
    bit [31:0] target;
    bit [31:0] model_next;
    bit [31:0] value;
    int unsigned epoch;
    int unsigned refused;
    int unsigned triggered_epochs;
    int unsigned next_step;
    bit latency_refused;
    tb_overload_snapshot_t span;
    int unsigned required;
    int unsigned truncations_required;

    // Draw and print the whole schedule before anything runs
    if (!$value$plusargs("SEED=%d", seed)) $fatal(1, "tb_top_reconfig_modes needs +SEED=N");
    draw_schedule(seed, schedule);
    foreach (schedule[index]) begin
      set = schedule[index].set;
      $display("schedule %0d: wait %0d ticks, %0d ahead, %0d ticks, window %0d, mask %06h, %s, %0d uplinks, policy %0d",
               index, schedule[index].wait_ticks, schedule[index].ahead, set.slice_ticks,
               set.window, set.link_mask,
               set.mode ? $sformatf("triggered %0d/%0d", set.trigger_before, set.trigger_after) :
               "streaming", set.uplinks, set.policy);
    end

    env = new("tb_top_reconfig_modes", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 4_000_000;
    env.start();

    // Load every link as in the full-load run, with triggers throughout
    current = tb_default_set();
    env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
    env.set_skew(20, 1);
    foreach (env.fe[l]) begin
      env.fe[l].burst_words   = 40;
      env.fe[l].frame_timeout = 16;
    end
    env.set_trigger_latency(Latency, latency_refused);
    env.timing.trigger_chance = 0.03;
    env.timing.delay_min = 20;
    env.timing.delay_max = 150;
    env.start_run(current, 48'h0000_0900_0000, 32'h0000_FFF8);

    // Commit the schedule's sets in turn
    epoch = 0;
    next_step = 0;
    while (epoch < Commits) begin
      bit accepted;
      int unsigned reason;
      int unsigned ahead;
      bw_report::check(next_step < schedule.size(), "the schedule ran out of sets");
      if (next_step >= schedule.size()) break;
      set = schedule[next_step].set;
      ahead = schedule[next_step].ahead;
      next_step++;

      // Wait, and take the slices that opened while overload held as required truncations
      env.overload_span_start(span);
      env.wait_ticks(schedule[next_step-1].wait_ticks);
      env.overload_span_end(span, required);
      truncations_required += required;
      env.rc.stage_set(set);
      env.rc.read(RegNewestSlice, newest);

      // A set that adds a link must aim past the slot reserve of the set in force
      if ((set.link_mask & ~current.link_mask) != 0 && ahead <= (80 + current.slice_ticks - 1) /
          current.slice_ticks + 1)
        ahead = (80 + current.slice_ticks - 1) / current.slice_ticks + 2;

      // The model opens slices ahead of the block while the window lags, and
      // cannot move a slice it has opened into a new epoch, so aim past it
      target = newest + ahead;
      model_next = env.model.run.first_id + env.model.run.newest + 2;
      if (tb_id_after(model_next, target)) target = model_next;
      env.rc.commit_at_slice(target, accepted, reason);
      if (!accepted) begin
        refused++;
        bw_report::check(reason == ReasonTargetOpened || reason == ReasonTargetNear, $sformatf(
                         "commit refused with reason %0d", reason));
        bw_report::check(refused < Spares, "too many commits refused");
        continue;
      end
      epoch++;
      current = set;
      if (set.mode) triggered_epochs++;
      $display("[%0d] epoch %0d: schedule step %0d", env.clock.cycle, epoch, next_step - 1);
      // A triggered epoch on two uplinks can leave a readout backlog of up to 64 events
      // and every held slice, which takes a few hundred thousand cycles to send, so a
      // commit behind it waits that long for its slice
      env.rc.wait_epoch(epoch, 20000);
      env.check_page_bound(0, 0);
    end

    // Run on, then stop and account for every hit
    env.wait_ticks(1500);
    env.timing.trigger_chance = 0.0;
    env.stop_and_check_events(20000);
    env.check_no_loss_events();
    env.check_truncation_count();
    env.rc.read(RegEpoch, value);
    bw_report::check(value[15:0] == Commits, $sformatf("EPOCH %08h", value));
    $display("[%0d] %0d commits applied (%0d triggered), %0d refused, %0d slices required truncated",
             env.clock.cycle, epoch, triggered_epochs, refused, truncations_required);
    env.finish();
  end
endmodule
