// Front-end timestamp wrap inside an open slice under watermark closure

`timescale 1ps / 1ps

module tb_top_wm_wrap;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    tb_time_t start_time;
    int unsigned straddling;
    tb_time_t wrap_time;

    env = new("tb_top_wm_wrap", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 400_000;
    env.start();

    // Every link live with moderate skew, so that only the watermark closes slices
    set = tb_default_set();
    set.slice_ticks = 128;
    env.set_traffic(24'hFF_FFFF, 20.0, 1.0, 20.0, 1.0);
    env.set_skew(300, 4);
    env.scoreboard.check_close_delay = 1;

    // Start 448 ticks before the 24-bit timestamp wraps, in the middle of slice 3
    start_time = 48'h0123_45FF_FE40;
    wrap_time = 48'h0123_4600_0000;
    env.start_run(set, start_time, 32'd500);
    env.wait_ticks(14 * 128);
    bw_report::check(env.clock.now > wrap_time, "local time did not pass the wrap");
    env.stop_and_check();
    env.check_watermark_closure(24'hFF_FFFF);

    // Count hits that share their slice with a hit from the other side of the wrap
    foreach (env.model.hits[i]) begin
      int k;
      k = env.model.hits[i].slice_index;
      if (k < 0 || env.model.hits[i].tick_time >= wrap_time) continue;
      if (env.model.slice_start(k) < wrap_time && env.model.slice_end(k) > wrap_time) straddling++;
    end
    $display("[%0d] %0d hits sent before the wrap into the slice that holds it", env.clock.cycle,
             straddling);
    bw_report::check(straddling > 100, "too few hits before the wrap in its slice");
    env.finish();
  end
endmodule
