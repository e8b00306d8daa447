// Long stave silence under HOLD

`timescale 1ps / 1ps

module tb_top_hold_long_silence;
  import bw_tb_pkg::*;

  localparam string Name = "tb_top_hold_long_silence";
  localparam int unsigned SliceTicks = 64;
  localparam int unsigned Window = 4;
  localparam int unsigned BehindSlices = 300;
  localparam int unsigned ResumedTicks = 3000;
  localparam bit [31:0] FirstId = 32'hFFFF_FF00;
  localparam tb_time_t StartTime = 48'h0000_1500_0000;

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;

  initial begin
    tb_param_set_t set;
    bit [31:0] newest_before;
    bit [31:0] newest_after;
    tb_time_t resumed_at;
    int behind;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    adm.start_hold_run(600_000, bw_adm_monitor::HoldLinkTimeout);

    // HOLD, 0.6 hits per tick on every link, 3 to 8 ticks behind
    set = adm.hold_set(SliceTicks, Window);
    adm.hold_traffic();
    env.start_run(set, StartTime, FirstId);
    adm.run_ticks(20 * SliceTicks, 100);

    // Silence every link and wait until all of them are dead
    adm.silence_until_dead(24'hFF_FFFF, 50, newest_before);

    // Stay silent until the window lies a few hundred slices behind local time
    while ((env.clock.now - env.model.slice_start(int'(newest_before - FirstId))) / SliceTicks <
           BehindSlices)
      adm.run_ticks(1000, 1000);
    env.rc.read(RegNewestSlice, newest_after);
    bw_report::check(newest_after == newest_before, $sformatf(
                     "window moved from %0d to %0d with every link dead", newest_before,
                     newest_after));

    // Resume every link
    resumed_at = env.clock.now;
    behind = int'((resumed_at - env.model.slice_start(int'(newest_before - FirstId))) / SliceTicks);
    foreach (env.fe[l]) env.fe[l].resume(resumed_at);
    $display("[%0d] %s: front ends resume at tick %0h, %0d slices past newest slice %0d",
             env.clock.cycle, Name, resumed_at, behind, newest_before);
    adm.run_ticks(ResumedTicks, 100);
    adm.check_caught_up(newest_after, resumed_at);
    $display("[%0d] %s: newest slice %0d after %0d ticks", env.clock.cycle, Name, newest_after,
             ResumedTicks);

    // Every link is readmitted at the first close after it sent again
    env.check_dead_links(24'h00_0000);

    // Stop, drain and account for every hit
    adm.drain_hold_run();
    adm.check_hold_run();
    env.finish();
  end
endmodule
