// Triggered readout rate at 512-tick slices under full load

`timescale 1ps / 1ps

module tb_top_trig_throughput;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0000_4000;

  bw_tb_harness harness ();

  initial begin
    bw_trig_env env;
    tb_param_set_t set;
    bit refused;

    env = new("tb_top_trig_throughput", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 1_500_000;
    env.progress_cycles = 50_000;
    env.start();

    // 24 links near PHY capacity, 512-tick slices, before 16, after 48
    set = tb_default_set();
    set.slice_ticks = 512;
    set.window = 4;
    set.mode = 1'b1;
    set.trigger_before = 16;
    set.trigger_after = 48;
    set.high = 7000;
    set.low = 5000;
    env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
    env.set_skew(20, 1);
    foreach (env.fe[l]) begin
      env.fe[l].burst_words   = 40;
      env.fe[l].frame_timeout = 16;
    end
    env.set_trigger_latency(400, refused);

    // About one trigger every 70 ticks, near 60% of what four uplinks carry
    env.timing.trigger_chance = 1.0 / 70.0;
    env.timing.delay_min = 20;
    env.timing.delay_max = 300;
    env.start_run(set, Start, 32'd0);
    env.wait_ticks(8 * 512);
    env.timing.trigger_chance = 0.0;
    env.stop_and_check_events();
    env.events.report_rate(4);
    bw_report::check(env.events.events > 30, $sformatf("only %0d events", env.events.events));
    env.finish();
  end
endmodule
