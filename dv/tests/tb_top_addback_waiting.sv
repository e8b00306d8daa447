// Overload kept by a link added back while it waits

`timescale 1ps / 1ps

module tb_top_addback_waiting;
  import bw_tb_pkg::*;

  localparam string Name = "tb_top_addback_waiting";
  localparam bit [23:0] FirstMask = 24'h00_00FF;
  localparam int unsigned AddedLink = 9;
  localparam int unsigned LagTicks = 480;
  localparam int unsigned SliceTicks = 16;
  localparam int unsigned Window = 4;
  localparam int unsigned CommitOffset = 8;
  localparam bit [31:0] FirstId = 32'hFFFF_FFC0;
  localparam tb_time_t StartTime = 48'h0000_1100_0000;

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;

  // Highest slice whose record has ended, as an index
  function automatic int last_emitted();
    int highest;
    highest = -1;
    foreach (adm.records[i])
    if (adm.records[i].well_formed && int'(adm.records[i].id - FirstId) > highest)
      highest = int'(adm.records[i].id - FirstId);
    return highest;
  endfunction

  initial begin
    tb_param_set_t set;
    bit accepted;
    int unsigned reason;
    bit [31:0] target;
    bit [31:0] newest;
    bit [31:0] status;
    bit [31:0] pages;
    int target_index;
    int unsigned reserve;
    int unsigned waiting_reads;
    int unsigned alone_reads;
    int unsigned clear_while_waiting;
    bit clear_seen;
    longint unsigned released_cycle;
    longint unsigned clear_cycle;
    bit [31:0] clear_newest;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    env.allow_overflows = 1;
    adm.expect_no_truncation = 1;
    adm.expect_no_forced_close = 1;
    adm.expect_overload = 1;
    adm.expect_hold = 1;

    // Links 0 to 7 in the mask, 480 ticks behind, and link 9 outside it with no lag
    env.setup_run(set, 1_000_000, SliceTicks, Window, FirstMask, FirstMask | (24'h1 << AddedLink),
                  2, .adm(adm));
    set.policy = 1'b0;
    reserve = (80 + SliceTicks - 1) / SliceTicks + 1;
    foreach (env.fe[l]) begin
      env.fe[l].latency = (l == AddedLink) ? 0 : LagTicks + tb_range(0, 4);
      env.fe[l].jitter  = 1;
    end
    env.start_run(set, StartTime, FirstId);
    adm.run_ticks(LagTicks + 20 * SliceTicks, 100);

    // Stall every uplink until the slot ring sets overload
    env.xoff_mid_record();
    adm.run_ticks(700, 50);
    env.rc.read(bw_adm_reg::Status, status);
    bw_report::check(status[16], $sformatf("STATUS %08h, no overload in the stall", status));

    // Add link 9 back from the slice after next. Its items there wait beyond the
    // window, about 30 slices ahead of the other links.
    set.link_mask = FirstMask | (24'h1 << AddedLink);
    env.rc.stage_set(set);
    while ((env.clock.now - StartTime) % SliceTicks != CommitOffset) env.wait_cycles(1);
    target_index = int'((env.clock.now - StartTime) / SliceTicks) + 2;
    target = FirstId + 32'(target_index);
    env.rc.read(RegNewestSlice, newest);
    bw_report::check(target_index > env.model.run.newest, $sformatf(
                     "target %0d is not beyond the model's newest slice %0d",
                     target,
                     FirstId + env.model.run.newest
                     ));
    env.rc.commit_at_slice(target, accepted, reason);
    bw_report::check(accepted, $sformatf(
                     "commit for slice %0d refused with reason %0d", target, reason));
    $display("[%0d] %s: newest open slice %0d, commit adds link %0d from slice %0d",
             env.clock.cycle, Name, newest, AddedLink, target);

    // Let the added link's first items of the target wait, then end the stall
    while (env.clock.now < env.model.slice_start(
        target_index
    ) + 4 * SliceTicks)
    adm.run_ticks(16, 16);
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
    released_cycle = env.clock.cycle;
    $display("[%0d] %s: XOFF released", env.clock.cycle, Name);

    // While the block's newest slice, read after STATUS, is short of the target,
    // the added link has waited since the stall, so overload must read set
    clear_seen = 0;
    while (env.clock.cycle < released_cycle + 60_000) begin
      env.rc.read(bw_adm_reg::Status, status);
      env.rc.read(RegNewestSlice, newest);
      env.rc.read(RegPagesUsed, pages);
      if (int'(newest - target) < 0) begin
        waiting_reads++;
        if (!status[16]) begin
          clear_while_waiting++;
          if (clear_while_waiting <= 3)
            bw_report::error(
                $sformatf(
                "overload clear with the newest slice %0d short of target %0d", newest, target));
        end else if (pages < set.low &&
                     int'(newest - FirstId) - last_emitted() + 1 < 32 - int'(reserve))
          alone_reads++;
      end else if (!status[16]) begin
        clear_seen   = 1;
        clear_cycle  = env.clock.cycle;
        clear_newest = newest;
        break;
      end
    end
    bw_report::check(
        clear_while_waiting == 0, $sformatf(
        "overload read clear %0d times while the added link waited", clear_while_waiting));
    $display(
        "[%0d] %s: %0d reads with the window short of the target, %0d of them with pages below LOW and slots free",
        env.clock.cycle, Name, waiting_reads, alone_reads);
    bw_report::check(alone_reads >= 3, $sformatf(
                     "only %0d reads found overload kept by the waiting link alone", alone_reads));
    bw_report::check(clear_seen, "overload did not clear once the window reached the added link");
    if (clear_seen)
      $display(
          "[%0d] %s: overload read clear %0d cycles after the release, newest slice %0d",
          env.clock.cycle,
          Name,
          clear_cycle - released_cycle,
          clear_newest
      );

    // Run on, then stop and account for every hit
    adm.run_ticks(10 * SliceTicks, 50);
    adm.poll_status();
    env.quiesce_links();
    env.rc.run_stop();
    env.rc.wait_drained(8000);
    env.check_run_complete();
    env.check_counters();
    adm.check_final();
    adm.check_accounted(0, 1);
    env.finish();
  end
endmodule
