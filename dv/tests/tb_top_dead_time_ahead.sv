// Run start time ahead of the timing stream

`timescale 1ps / 1ps

module tb_top_dead_time_ahead;
  import bw_tb_pkg::*;

  localparam int unsigned AheadTicks = 10_000;
  localparam int unsigned Timeout = 120_000;
  localparam int unsigned FirstTimeAfterTicks = 3000;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    tb_time_t start_time;
    bit accepted;
    int unsigned reason;
    longint least_age;

    env = new("tb_top_dead_time_ahead", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 600_000;
    env.start();

    set = tb_default_set();
    set.slice_ticks = 128;
    env.set_traffic(24'hFF_FFFF, 20.0, 1.0, 20.0, 1.0);
    env.set_skew(200, 2);
    env.rc.set_link_timeout(Timeout);
    env.rc.write(RegIrqEnable, 32'h0000_0100);

    // Start the run 10,000 ticks ahead of the front ends and the timing stream, and
    // hold the first TIME message back for 3,000 ticks
    start_time = 48'h0000_0800_0000;
    env.rc.stage_set(set);
    env.rc.run_start(start_time, 32'd100, accepted, reason);
    bw_report::check(accepted, $sformatf("run start refused with reason %0d", reason));
    env.clock.rebase(env.clock.now - AheadTicks);
    env.local_offset = AheadTicks;
    env.start_links(start_time);
    env.timing_enabled = 0;
    $display("[%0d] local time %0h, front ends at %0h, run start %0h", env.clock.cycle,
             env.local_time(), env.clock.now, start_time);

    // Every link looks older than the timeout but keeps sending
    env.wait_ticks(FirstTimeAfterTicks / 2);
    env.check_dead_links(24'h00_0000);
    env.wait_ticks(FirstTimeAfterTicks / 2);
    env.check_dead_links(24'h00_0000);
    least_age = env.model.link_age(0, env.clock.cycle);
    for (int l = 1; l < 24; l++)
    if (env.model.link_age(l, env.clock.cycle) < least_age)
      least_age = env.model.link_age(l, env.clock.cycle);
    $display("[%0d] least link age %0d cycles before the first TIME message", env.clock.cycle,
             least_age);
    bw_report::check(least_age > Timeout, $sformatf(
                     "least link age %0d cycles, not past the timeout of %0d", least_age, Timeout));

    // Let TIME messages bring local time back to the front ends, then run past the start
    env.timing_enabled = 1;
    env.wait_ticks(AheadTicks - FirstTimeAfterTicks);
    env.check_dead_links(24'h00_0000);
    env.wait_ticks(30 * set.slice_ticks);
    env.check_dead_links(24'h00_0000);

    // No link died, and every slice closed by watermark with no dead link
    env.stop_and_check();
    env.check_watermark_closure(24'hFF_FFFF);
    foreach (env.model.run.record_dead[k])
    bw_report::check(env.model.run.record_dead[k] == 0, $sformatf(
                     "slice %0d: dead links %06h", env.model.run.first_id + k,
                     env.model.run.record_dead[k]));
    bw_report::check(env.model.run.records >= 25, $sformatf(
                     "only %0d slices emitted", env.model.run.records));
    env.check_no_loss();
    env.finish();
  end
endmodule
