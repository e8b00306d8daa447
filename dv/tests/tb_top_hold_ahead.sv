// Links far beyond the window under HOLD

`timescale 1ps / 1ps

module bw_hold_ahead_test #(
    parameter string Name = "tb_top_hold_ahead_start",
    parameter bit DuringRun = 1'b0
);
  import bw_tb_pkg::*;

  localparam int unsigned SliceTicks = 64;
  localparam int unsigned Window = 8;
  localparam int unsigned StartBehindTicks = 4000;
  localparam int unsigned JumpTicks = 4500;
  localparam int unsigned RunTicks = 1500;
  localparam bit [31:0] FirstId = 32'd3000;
  localparam tb_time_t StartTime = 48'h0000_1300_0000;

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;

  initial begin
    tb_param_set_t set;
    bit accepted;
    int unsigned reason;
    bit [31:0] newest_before;
    bit [31:0] newest_after;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    env.watchdog_cycles = 400_000;
    env.allow_overflows = 1;
    adm.expect_no_truncation = 1;
    adm.expect_no_forced_close = 1;
    env.start();
    adm.start();

    // Keep tready high on every uplink
    foreach (env.serializer[u]) env.serializer[u].beats_per_15 = 15;

    // HOLD, default thresholds, 0.6 hits per tick on every link, 3 to 8 ticks behind
    set = tb_default_set();
    set.policy = 1'b0;
    set.slice_ticks = SliceTicks;
    set.window = Window;
    env.set_traffic(24'hFF_FFFF, 30.0, 1.0, 20.0, 1.0);
    foreach (env.fe[l]) begin
      env.fe[l].latency = tb_range(3, 8);
      env.fe[l].jitter = 1;
    end

    if (!DuringRun) begin
      // Start 4,000 ticks behind the detector's clock, then set local time to it
      // with one TIME message once the start reads accepted
      env.rc.stage_set(set);
      env.rc.run_start(StartTime, FirstId, accepted, reason);
      bw_report::check(accepted, $sformatf("run start refused with reason %0d", reason));
      env.timing_enabled = 1;
      env.jump_time(StartBehindTicks);
      env.start_links(StartTime);
      $display("[%0d] %s: run started at %0h, detector clock %0h", env.clock.cycle, Name,
               StartTime, env.clock.now);
    end else begin
      // Run at the detector's clock, then move it and local time on together
      env.start_run(set, StartTime, FirstId);
      adm.run_ticks(40 * SliceTicks, 200);
      env.rc.read(RegNewestSlice, newest_before);
      env.jump_time(JumpTicks);
    end

    // Let the window catch up and run on
    adm.run_ticks(RunTicks, 100);
    env.rc.read(RegNewestSlice, newest_after);
    if (DuringRun)
      $display("[%0d] %s: newest slice %0d before the jump, %0d after it", env.clock.cycle, Name,
               newest_before, newest_after);
    bw_report::check(int'(newest_after - FirstId) >= int'((env.clock.now - StartTime) / SliceTicks) -
                         int'(Window) - 4, $sformatf(
                     "newest slice %0d has not caught up with the links", newest_after));

    // Stop, drain and account for every hit
    adm.poll_status();
    env.quiesce_links();
    env.rc.run_stop();
    env.rc.wait_drained(8000);
    env.check_run_complete();
    env.check_counters();
    adm.check_final();
    adm.check_frames_kept();
    adm.check_accounted(0, 0);
    env.check_no_loss();
    env.finish();
  end
endmodule

module tb_top_hold_ahead_start;
  bw_hold_ahead_test #(.Name("tb_top_hold_ahead_start"), .DuringRun(1'b0)) test ();
endmodule

module tb_top_hold_ahead_jump;
  bw_hold_ahead_test #(.Name("tb_top_hold_ahead_jump"), .DuringRun(1'b1)) test ();
endmodule
