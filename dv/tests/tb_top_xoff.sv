// Throttled tready and XOFF on two uplinks

`timescale 1ps / 1ps

module tb_top_xoff;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    int unsigned xoff_cycles;

    env = new("tb_top_xoff", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 600_000;
    env.start();

    // Throttle every serializer and raise XOFF at random
    foreach (env.serializer[u]) begin
      env.serializer[u].stall_chance = 0.2;
      env.serializer[u].xoff_chance = 0.002;
      env.serializer[u].xoff_min = 10;
      env.serializer[u].xoff_max = 600;
    end

    // Two uplinks, 128-tick slices, bursty links at 30%
    set = tb_default_set();
    set.slice_ticks = 128;
    set.uplinks = 2;
    env.set_traffic(24'hFF_FFFF, 30.0, 2.0, 70.0, 2.0);
    env.set_skew(600, 8);
    env.start_run(set, 48'h0000_0000_8000, 32'd5000);
    env.wait_ticks(24 * 128);
    env.stop_and_check();
    foreach (env.serializer[u]) xoff_cycles += env.serializer[u].xoff_cycles;
    $display("[%0d] XOFF held for %0d uplink cycles in all", env.clock.cycle, xoff_cycles);
    bw_report::check(xoff_cycles > 1000, "XOFF was hardly exercised");
    env.finish();
  end
endmodule
