// Twenty random commits of all six staged fields under full load

`timescale 1ps / 1ps

module tb_top_reconfig_modes;
  import bw_tb_pkg::*;

  localparam int unsigned Latency = 200;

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

  initial begin
    bw_trig_env env;
    tb_param_set_t set;
    bit [31:0] newest;
    bit [31:0] target;
    bit [31:0] model_next;
    bit [31:0] value;
    int unsigned epoch;
    int unsigned refused;
    int unsigned triggered_epochs;
    int unsigned lengths[3];
    bit latency_refused;

    env = new("tb_top_reconfig_modes", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 4_000_000;
    env.start();
    lengths = '{128, 256, 512};

    // Load every link as in the full-load run, with triggers throughout
    set = tb_default_set();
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
    env.start_run(set, 48'h0000_0900_0000, 32'h0000_FFF8);

    // Draw every field, then a depth that passes validation
    epoch = 0;
    while (epoch < 20) begin
      bit accepted;
      int unsigned reason;
      int unsigned depth;
      env.wait_ticks(tb_range(100, 400));
      set = tb_default_set();
      set.slice_ticks = lengths[tb_range(0, 2)];
      if (tb_chance(0.3)) set.link_mask[tb_range(0, 23)] = 1'b0;
      if (tb_chance(0.2)) set.link_mask[tb_range(0, 23)] = 1'b0;
      set.mode = tb_chance(0.5);
      if (set.mode) begin
        set.trigger_before = tb_range(0, 200);
        set.trigger_after  = tb_range(0, 200);
      end
      set.uplinks = tb_chance(0.25) ? 2 : 4;
      set.policy  = tb_chance(0.5);
      depth = deepest(set);
      set.window = tb_range(depth > 2 ? 2 : 1, depth);
      env.rc.stage_set(set);
      env.rc.read(RegNewestSlice, newest);

      // The model opens slices ahead of the block while the window lags, and
      // cannot move a slice it has opened into a new epoch, so aim past it
      target = newest + tb_range(2, 4);
      model_next = env.model.run.first_id + env.model.run.newest + 2;
      if (tb_id_after(model_next, target)) target = model_next;
      env.rc.commit_at_slice(target, accepted, reason);
      if (!accepted) begin
        refused++;
        bw_report::check(reason == 6, $sformatf("commit refused with reason %0d", reason));
        bw_report::check(refused < 5, "too many commits refused");
        continue;
      end
      epoch++;
      if (set.mode) triggered_epochs++;
      $display("[%0d] epoch %0d: %0d ticks, window %0d, mask %06h, %s, %0d uplinks, policy %0d",
               env.clock.cycle, epoch, set.slice_ticks, set.window, set.link_mask,
               set.mode ? $sformatf("triggered %0d/%0d", set.trigger_before, set.trigger_after) :
               "streaming", set.uplinks, set.policy);
      // A triggered epoch on two uplinks can leave a readout backlog of up to 64 events
      // and every held slice, which takes a few hundred thousand cycles to send, so a
      // commit behind it waits that long for its slice
      env.rc.wait_epoch(epoch, 20000);
      env.check_page_bound();
    end

    // Run on, then stop and account for every hit
    env.wait_ticks(1500);
    env.timing.trigger_chance = 0.0;
    env.stop_and_check_events(20000);
    env.check_no_loss_events();
    env.check_truncation_count();
    env.check_page_bound(1);
    env.rc.read(RegEpoch, value);
    bw_report::check(value[15:0] == 20, $sformatf("EPOCH %08h", value));
    $display("[%0d] %0d commits applied (%0d triggered), %0d refused as already open",
             env.clock.cycle, epoch, triggered_epochs, refused);
    env.finish();
  end
endmodule
