// Stave power cycle under HOLD

`timescale 1ps / 1ps

module tb_top_hold_power_cycle;
  import bw_tb_pkg::*;

  localparam string Name = "tb_top_hold_power_cycle";
  localparam int unsigned SliceTicks = 4096;
  localparam int unsigned Timeout = 26_524;
  localparam int unsigned TrafficTicks = 200;
  localparam longint unsigned JumpTicks = 6_000_000;
  localparam int unsigned ResumedTicks = 8000;
  localparam bit [31:0] FirstId = 32'd50;
  localparam tb_time_t StartTime = 48'h0000_1400_0000;

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;

  initial begin
    tb_param_set_t set;
    bit [31:0] newest_before;
    bit [31:0] newest_after;
    tb_time_t resumed_at;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    adm.start_hold_run(600_000, Timeout);

    // One open slice of 4,096 ticks, 0.1 hits per link and tick. With one slice
    // open, a link that crosses its end closes it by depth, so hits of slower
    // links near the end may be stale.
    set = adm.hold_set(SliceTicks, 1);
    set.low = 6200;
    set.high = 7000;
    adm.hold_traffic(5.0, 45.0);
    env.start_run(set, StartTime, FirstId);
    adm.run_ticks(TrafficTicks, 100);

    // Power the stave off and wait until every link is dead
    adm.silence_until_dead(24'hFF_FFFF, 100, newest_before);

    // Stand for 0.3 s of silence with two TIME messages of 6,000,000 ticks, each
    // inside the reach of a 24-bit timestamp
    env.jump_time(JumpTicks);
    env.wait_cycles(20);
    env.jump_time(JumpTicks);
    env.wait_cycles(20);

    // Power the stave on again
    resumed_at = env.clock.now;
    foreach (env.fe[l]) env.fe[l].resume(resumed_at);
    $display("[%0d] %s: front ends resume at tick %0h, %0d slices past newest slice %0d",
             env.clock.cycle, Name, resumed_at,
             (resumed_at - env.model.slice_start(int'(newest_before - FirstId))) / SliceTicks,
             newest_before);
    adm.run_ticks(ResumedTicks, 200);
    adm.check_caught_up(newest_after, resumed_at);
    $display("[%0d] %s: newest slice %0d after %0d ticks", env.clock.cycle, Name, newest_after,
             ResumedTicks);

    // Stop, drain and account for every hit
    adm.drain_hold_run(20000);
    adm.check_hold_run(.judge(0));
    env.finish();
  end
endmodule
