// Links far beyond the window

`timescale 1ps / 1ps

module bw_hold_ahead_test #(
    parameter string Name = "tb_top_hold_ahead_start",
    parameter int unsigned SliceTicks = 64,
    parameter int unsigned Window = 8,
    parameter int unsigned Uplinks = 4,
    parameter int unsigned BeatsPer15 = 15,
    parameter bit Truncate = 1'b0,
    parameter int unsigned Low = 4096,
    parameter int unsigned High = 6144,
    parameter int unsigned StartBehindTicks = 4000,
    parameter int unsigned PreJumpTicks = 40 * SliceTicks,
    parameter int unsigned JumpTicks = 0,
    parameter int unsigned XoffDelayCycles = 150,
    parameter int unsigned XoffCycles = 0,
    parameter int unsigned RunTicks = 1500,
    parameter longint unsigned WatchdogCycles = 400_000
);
  import bw_tb_pkg::*;

  localparam bit [31:0] FirstId = 32'd3000;
  localparam tb_time_t StartTime = 48'h0000_1300_0000;

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;

  int unsigned uplink_records[4];

  initial begin
    tb_param_set_t set;
    bit accepted;
    int unsigned reason;
    bit [31:0] newest_before;
    bit [31:0] newest_after;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    adm.expect_overload = XoffCycles != 0;
    adm.expect_hold = XoffCycles != 0 && !Truncate;
    adm.start_hold_run(WatchdogCycles, .beats_per_15(BeatsPer15), .truncate(Truncate));

    // 0.6 hits per tick on every link, 3 to 8 ticks behind
    set = adm.hold_set(SliceTicks, Window, Truncate);
    set.uplinks = Uplinks;
    set.low = Low;
    set.high = High;
    adm.hold_traffic();

    if (StartBehindTicks != 0) begin
      // Start behind the detector's clock, then set local time to it with
      // one TIME message once the start reads accepted
      env.rc.stage_set(set);
      env.rc.run_start(StartTime, FirstId, accepted, reason);
      bw_report::check(accepted, $sformatf("run start refused with reason %0d", reason));
      env.timing_enabled = 1;
      env.jump_time(StartBehindTicks);
      env.start_links(StartTime);
      $display("[%0d] %s: run started at %0h, detector clock %0h", env.clock.cycle, Name,
               StartTime, env.clock.now);
    end else begin
      env.start_run(set, StartTime, FirstId);
    end

    if (JumpTicks != 0) begin
      // Run, then move the detector's clock and local time on together
      adm.run_ticks(PreJumpTicks, 200);
      env.rc.read(RegNewestSlice, newest_before);
      env.jump_time(JumpTicks);

      // Stall every uplink for part of the catch-up
      if (XoffCycles != 0) begin
        env.wait_cycles(XoffDelayCycles);
        foreach (env.serializer[u]) env.serializer[u].force_xoff = 1;
        env.rc.read(RegNewestSlice, newest_after);
        $display("[%0d] %s: every uplink in XOFF for %0d cycles, newest slice %0d",
                 env.clock.cycle, Name, XoffCycles, newest_after);
        env.wait_cycles(XoffCycles);
        foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
        env.rc.read(RegNewestSlice, newest_after);
        $display("[%0d] %s: XOFF released, newest slice %0d", env.clock.cycle, Name,
                 newest_after);
      end
    end

    // Let the window catch up and run on
    adm.run_ticks(RunTicks, 100);
    env.rc.read(RegNewestSlice, newest_after);
    if (JumpTicks != 0)
      $display("[%0d] %s: newest slice %0d before the jump, %0d after it", env.clock.cycle, Name,
               newest_before, newest_after);
    bw_report::check(int'(newest_after - FirstId) >= int'((env.clock.now - StartTime) / SliceTicks) -
                         int'(Window) - 4, $sformatf(
                     "newest slice %0d has not caught up with the links", newest_after));

    // Stop, drain and account for every hit
    adm.drain_hold_run();
    $display("[%0d] %s: records on uplinks 0 to 3: %0d %0d %0d %0d", env.clock.cycle, Name,
             uplink_records[0], uplink_records[1], uplink_records[2], uplink_records[3]);

    // Let a hit be stale only where the model allows it, which is around a
    // window-depth close or while overload may be set
    adm.check_hold_run(.judge(0), .truncate(Truncate));
    env.finish();
  end

  // Count the records that end on each uplink
  always @(posedge harness.clk)
    for (int u = 0; u < 4; u++)
      if (harness.up.tvalid[u] && harness.up.tready[u] && harness.up.tlast[u]) uplink_records[u]++;
endmodule

module tb_top_hold_ahead_start;
  bw_hold_ahead_test #(.Name("tb_top_hold_ahead_start")) test ();
endmodule

module tb_top_hold_ahead_jump;
  bw_hold_ahead_test #(
      .Name("tb_top_hold_ahead_jump"),
      .StartBehindTicks(0),
      .JumpTicks(4500)
  ) test ();
endmodule

// Two uplinks at the serializer's line rate take one empty record about every
// 15 cycles, so faster closes run the slot ring short.
module tb_top_hold_ahead_start_two_uplinks;
  bw_hold_ahead_test #(
      .Name("tb_top_hold_ahead_start_two_uplinks"),
      .Uplinks(2),
      .BeatsPer15(4)
  ) test ();
endmodule

module tb_top_hold_ahead_jump_two_uplinks;
  bw_hold_ahead_test #(
      .Name("tb_top_hold_ahead_jump_two_uplinks"),
      .Uplinks(2),
      .BeatsPer15(4),
      .StartBehindTicks(0),
      .JumpTicks(4500)
  ) test ();
endmodule

module tb_top_hold_ahead_short_slices;
  bw_hold_ahead_test #(
      .Name("tb_top_hold_ahead_short_slices"),
      .SliceTicks(16),
      .Window(16)
  ) test ();
endmodule

// With one open slice the leading link closes every slice by window depth as
// soon as it passes the end, so a lagging link's last hits there may be stale.
module tb_top_hold_ahead_long_slices;
  bw_hold_ahead_test #(
      .Name("tb_top_hold_ahead_long_slices"),
      .SliceTicks(4096),
      .Window(1),
      .Low(6400),
      .High(7800),
      .StartBehindTicks(3000),
      .PreJumpTicks(2 * 4096),
      .JumpTicks(3 * 4096),
      .RunTicks(5000),
      .WatchdogCycles(700_000)
  ) test ();
endmodule

module tb_top_truncate_ahead_jump;
  bw_hold_ahead_test #(
      .Name("tb_top_truncate_ahead_jump"),
      .Truncate(1'b1),
      .StartBehindTicks(0),
      .JumpTicks(4500)
  ) test ();
endmodule

module tb_top_truncate_ahead_jump_two_uplinks;
  bw_hold_ahead_test #(
      .Name("tb_top_truncate_ahead_jump_two_uplinks"),
      .Uplinks(2),
      .BeatsPer15(4),
      .Truncate(1'b1),
      .StartBehindTicks(0),
      .JumpTicks(4500)
  ) test ();
endmodule

module tb_top_hold_ahead_jump_xoff;
  bw_hold_ahead_test #(
      .Name("tb_top_hold_ahead_jump_xoff"),
      .StartBehindTicks(0),
      .JumpTicks(4500),
      .XoffCycles(3000)
  ) test ();
endmodule

module tb_top_truncate_ahead_jump_xoff;
  bw_hold_ahead_test #(
      .Name("tb_top_truncate_ahead_jump_xoff"),
      .Truncate(1'b1),
      .StartBehindTicks(0),
      .JumpTicks(4500),
      .XoffCycles(3000)
  ) test ();
endmodule
