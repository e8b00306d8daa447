// Front ends that send their held hits after HOLD

`timescale 1ps / 1ps

module tb_top_hold_backlog;
  import bw_tb_pkg::*;

  localparam string Name = "tb_top_hold_backlog";
  localparam int unsigned SliceTicks = 16;
  localparam int unsigned Window = 16;
  localparam int unsigned ReactionTicks = 60;
  localparam int unsigned StallCycles = 9500;
  localparam int unsigned Stalls = 2;
  localparam bit [31:0] FirstId = 32'd700;
  localparam tb_time_t StartTime = 48'h0000_1500_0000;

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;

  // Report each rise and fall of hold on any link
  initial begin
    bit [23:0] last_hold;
    int unsigned changes;
    forever begin
      @(posedge harness.clk);
      if (env != null && env.phy.hold != last_hold && env.clock.cycle > 100) begin
        changes++;
        if (changes <= 40)
          $display("[%0d] %s: fe_hold %06h", env.clock.cycle, Name, env.phy.hold);
      end
      last_hold = (env != null) ? env.phy.hold : '0;
    end
  end

  initial begin
    tb_param_set_t set;
    bit [31:0] status;
    int unsigned kept_peak;
    tb_time_t lag_peak;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    env.watchdog_cycles = 400_000;
    env.allow_overflows = 1;
    adm.expect_overload = 1;
    adm.expect_hold = 1;
    adm.expect_no_truncation = 1;
    adm.expect_no_forced_close = 1;
    env.start();
    adm.start();

    // Thresholds far above the pages in use, so that only the slot ring sets overload
    set = tb_default_set();
    set.policy = 1'b0;
    set.slice_ticks = SliceTicks;
    set.window = Window;
    set.low = 1400;
    set.high = 1500;

    // One hit every 5 ticks, 3 to 10 ticks behind, hold obeyed at the last of 60
    // ticks, and the hits made while held kept and sent once hold falls
    env.set_traffic(24'hFF_FFFF, 1.0, 1.0, 0.0, 1.0, 5);
    foreach (env.fe[l]) begin
      env.fe[l].latency = tb_range(3, 10);
      env.fe[l].jitter = 1;
      env.fe[l].hold_reaction = ReactionTicks;
      env.fe[l].hold_worst_case = 1;
      env.fe[l].keep_held_hits = 1;
    end
    env.start_run(set, StartTime, FirstId);
    adm.run_ticks(360, 60);

    // Stall every uplink until the slot ring holds the links, then let the backlog go
    for (int stall = 0; stall < Stalls; stall++) begin
      foreach (env.serializer[u]) env.serializer[u].force_xoff = 1;
      $display("[%0d] %s: every uplink in XOFF for %0d cycles", env.clock.cycle, Name,
               StallCycles);
      env.wait_cycles(StallCycles / 2);
      env.rc.read(bw_adm_reg::Status, status);
      bw_report::check(status[16], $sformatf("STATUS %08h, no overload in the stall", status));
      env.wait_cycles(StallCycles - StallCycles / 2);
      foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
      $display("[%0d] %s: XOFF released", env.clock.cycle, Name);
      adm.run_ticks(1200, 60);
    end

    foreach (env.fe[l]) begin
      if (env.fe[l].backlog_peak > kept_peak) kept_peak = env.fe[l].backlog_peak;
      if (env.fe[l].backlog_lag_peak > lag_peak) lag_peak = env.fe[l].backlog_lag_peak;
    end
    $display("[%0d] %s: up to %0d hits kept while held, lag up to %0d ticks", env.clock.cycle,
             Name, kept_peak, lag_peak);
    bw_report::check(kept_peak != 0, "no front end kept a hit while held");

    // Stop, drain and account for every hit
    adm.poll_status();
    env.quiesce_links();
    env.rc.run_stop();
    env.rc.wait_drained(8000);
    env.check_run_complete();
    env.check_counters();
    adm.check_final();
    adm.check_frames_kept();
    adm.check_accounted(0, 1);
    env.check_no_loss(1);
    env.finish();
  end
endmodule
