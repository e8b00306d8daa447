// Triggered slices truncated while held slices fill the buffer

`timescale 1ps / 1ps

module tb_top_trig_overload;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0000_4000;
  localparam int unsigned SliceTicks = 256;

  bw_tb_harness harness ();

  initial begin
    bw_trig_env env;
    tb_param_set_t set;
    tb_overload_snapshot_t span;
    bit refused;
    int unsigned required;

    env = new("tb_top_trig_overload", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 1_500_000;
    env.progress_cycles = 50_000;
    env.start();

    // Full load, with LOW and HIGH just above what validation asks of the
    // window and the held slices
    set = tb_default_set();
    set.slice_ticks = SliceTicks;
    set.window = 2;
    set.uplinks = 4;
    set.mode = 1'b1;
    set.trigger_before = 16;
    set.trigger_after = 48;
    set.policy = 1'b1;
    set.low = 2100;
    set.high = 2600;
    env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
    env.set_skew(20, 1);
    foreach (env.fe[l]) begin
      env.fe[l].burst_words   = 40;
      env.fe[l].frame_timeout = 16;
    end
    env.set_trigger_latency(300, refused);
    env.timing.trigger_chance = 1.0 / 40.0;
    env.timing.delay_min = 20;
    env.timing.delay_max = 150;
    env.start_run(set, Start, 32'd0);
    env.wait_ticks(2 * SliceTicks);

    // Hold every uplink in XOFF, so events wait, triggers stay pending and
    // the held slices keep their pages
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 1;
    $display("[%0d] every uplink in XOFF", env.clock.cycle);
    env.wait_overload(64);

    // Slices that open while overload holds must be truncated whole, and the
    // pages must stay within the bound of the rules meanwhile
    env.overload_span_start(span);
    for (int i = 0; i < 3; i++) begin
      env.wait_ticks(SliceTicks);
      env.check_page_bound();
    end
    env.overload_span_end(span, required);
    bw_report::check(required >= 2, $sformatf(
                     "%0d slices shown to open during overload", required));

    // Let the events leave, so that overload clears, then stop and check
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
    $display("[%0d] XOFF released", env.clock.cycle);
    env.wait_ticks(12 * SliceTicks);
    env.timing.trigger_chance = 0.0;
    env.stop_and_check_events(8000);
    env.check_no_loss_events();
    env.check_truncation_count();
    $display("[%0d] %0d slices required truncated", env.clock.cycle, required);
    env.finish();
  end
endmodule
