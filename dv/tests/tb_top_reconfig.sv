// Twenty random commits under full load

`timescale 1ps / 1ps

module tb_top_reconfig;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    bw_adm_monitor adm;
    int unsigned uplinks;
    tb_param_set_t set;
    bit [31:0] newest;
    bit [31:0] value;
    int unsigned epoch;
    int unsigned refused;
    int unsigned lengths[3];
    int unsigned deepest[3];
    bit [23:0] current_mask;
    int unsigned current_ticks;

    env = new("tb_top_reconfig", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    env.watchdog_cycles = 1_500_000;
    env.scoreboard.allow_truncation = 1;
    env.start();

    // Slice lengths with the deepest window each allows below LOW
    lengths = '{128, 256, 512};
    deepest = '{16, 9, 5};

    // Load every link as in the full-load run, with little skew
    set = tb_default_set();
    env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
    env.set_skew(20, 1);
    foreach (env.fe[l]) begin
      env.fe[l].burst_words   = 40;
      env.fe[l].frame_timeout = 16;
    end
    env.start_run(set, 48'h0000_0700_0000, 32'h7FFF_FFF0);

    // Commit a random set a few slices ahead, twenty times
    epoch = 0;
    uplinks = 4;
    current_mask = set.link_mask;
    current_ticks = set.slice_ticks;
    while (epoch < 20) begin
      int unsigned choice;
      bit accepted;
      int unsigned reason;
      int unsigned ahead;
      bit [23:0] mask;
      env.wait_ticks(tb_range(50, 400));
      choice = tb_range(0, 2);
      mask   = 24'hFF_FFFF;
      if (tb_chance(0.3)) mask[tb_range(0, 23)] = 1'b0;
      if (tb_chance(0.2)) mask[tb_range(0, 23)] = 1'b0;
      env.rc.stage_slice_ticks(lengths[choice]);
      env.rc.stage_window(tb_range(2, deepest[choice]));
      env.rc.stage_link_mask(mask);
      // Full load needs four uplinks, so keep a two-uplink epoch short and alone
      uplinks = (uplinks == 4 && tb_chance(0.5)) ? 2 : 4;
      env.rc.stage_uplinks(uplinks);
      env.rc.stage_policy(tb_chance(0.5));
      env.rc.read(RegNewestSlice, newest);
      ahead = (uplinks == 2) ? 2 : tb_range(2, 4);

      // Aim a set that adds a link past the slot reserve of the set in force
      if ((mask & ~current_mask) != 0 && ahead <= (80 + current_ticks - 1) / current_ticks + 1)
        ahead = (80 + current_ticks - 1) / current_ticks + 2;
      env.rc.commit_at_slice(newest + ahead, accepted, reason);
      if (!accepted) begin
        refused++;
        bw_report::check(reason == ReasonTargetOpened || reason == ReasonTargetNear, $sformatf(
                         "commit refused with reason %0d", reason));
        bw_report::check(refused < 5, "too many commits refused");
        continue;
      end
      epoch++;
      current_mask = mask;
      current_ticks = lengths[choice];
      env.rc.wait_epoch(epoch);
    end

    // Run on under the last set, then stop and account for every hit
    env.wait_ticks(2000);
    env.stop_and_check();

    // Two uplinks cannot carry full load for long, so an epoch may overload the
    // buffer. Only then may hits be lost, and only in slices flagged truncated.
    if (env.model.run.truncated.size() == 0) env.check_no_loss();
    else adm.check_accounted();
    env.rc.read(RegEpoch, value);
    bw_report::check(value[15:0] == 20 && value[31:16] == 20, $sformatf("EPOCH %08h", value));
    $display("[%0d] %0d commits applied, %0d refused as already open, %0d slices truncated",
             env.clock.cycle, epoch, refused, env.model.run.truncated.size());
    env.finish();
  end
endmodule
