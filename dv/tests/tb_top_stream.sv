// Steady streaming with bursty sources on every link

`timescale 1ps / 1ps

module tb_top_stream;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    bit accepted;
    int unsigned reason;
    tb_time_t start_time;

    env = new("tb_top_stream", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 600_000;
    env.start();

    // Use the default set: 256-tick slices, window 8, four uplinks
    set = tb_default_set();
    env.rc.stage_set(set);

    // Give every link bursty hits at half occupancy and up to 40 us of skew
    env.set_traffic(24'hFF_FFFF, 40.0, 2.0, 40.0, 4.0);
    env.set_skew(1600, 8);
    env.trigger_chance = 0.01;
    start_time = 48'h0000_0040_0000;
    env.rc.run_start(start_time, 32'hFFFF_FFF8, accepted, reason);
    bw_report::check(accepted, $sformatf("run start refused with reason %0d", reason));
    env.start_links(start_time);

    // Stream about twenty slices, then stop and drain
    env.wait_ticks(20 * 256);
    env.quiesce_links();
    env.rc.run_stop();
    env.rc.wait_drained();
    env.check_run_complete();
    env.check_counters();
    env.finish();
  end
endmodule
