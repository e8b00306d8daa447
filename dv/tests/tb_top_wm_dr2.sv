// The slowest link's consecutive hits straddle a watermark close a few cycles apart

`timescale 1ps / 1ps

module tb_top_wm_dr2;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    int unsigned straddles;
    int previous;

    env = new("tb_top_wm_dr2", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 400_000;
    env.start();

    // 16-tick slices, so that nearly every frame of link 4 crosses a slice end
    set = tb_default_set();
    set.slice_ticks = 16;
    set.window = 16;
    env.set_traffic(24'hFF_FFFF, 20.0, 1.0, 20.0, 1.0);
    env.set_skew(20, 1);
    env.scoreboard.check_close_delay = 1;

    // Link 4 is the slowest by 150 ticks and sends at one word per tick
    env.fe[4].latency = 150;
    env.fe[4].jitter = 0;
    env.fe[4].full_rate = 1;
    env.fe[4].burst_words = 40;
    env.start_run(set, 48'h0000_0620_0000, 32'd0);
    env.wait_ticks(120 * 16);
    env.stop_and_check();
    env.check_watermark_closure(24'hFF_FFFF);

    // Count frames of link 4 whose hits fall on both sides of a slice end
    previous = -1;
    foreach (env.model.hits[i]) begin
      if (env.model.hits[i].link != 4 || env.model.hits[i].slice_index < 0) continue;
      if (previous >= 0 && env.model.hits[previous].commit_cycle == env.model.hits[i].commit_cycle &&
          env.model.hits[previous].slice_index != env.model.hits[i].slice_index)
        straddles++;
      previous = i;
    end
    $display("[%0d] link 4: %0d frames straddle a slice end", env.clock.cycle, straddles);
    bw_report::check(straddles > 50, "too few frames of link 4 straddle a slice end");
    env.finish();
  end
endmodule
