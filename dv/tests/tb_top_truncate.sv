// Buffer full behind a stalled back end: whole slices truncated

`timescale 1ps / 1ps

module tb_top_truncate;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    bit [31:0] peak;
    bit [31:0] free;
    int unsigned truncated;

    env = new("tb_top_truncate", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 900_000;
    env.start();

    // One open slice of 4096 ticks takes about 5,200 pages at full load
    set = tb_default_set();
    set.slice_ticks = 4096;
    set.window = 1;
    set.low = 6200;
    set.high = 7000;
    env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
    env.set_skew(20, 1);
    foreach (env.fe[l]) env.fe[l].burst_words = 40;
    env.scoreboard.allow_truncation = 1;

    // The block raises hold past HIGH. Front ends that ignore it fill the buffer, so slices are
    // truncated for want of a page.
    foreach (env.fe[l]) env.fe[l].ignore_hold = 1;

    // Hold every uplink in XOFF so that closed slices keep their pages
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 1;
    env.start_run(set, 48'h0000_0900_0000, 32'd40);
    env.wait_ticks(2 * 4096 + 1000);
    env.rc.read(RegPagesFree, free);
    $display("[%0d] %0d pages free behind XOFF", env.clock.cycle, free);
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;

    // Run on, then drain and account for every truncated hit
    env.wait_ticks(4096);
    env.rc.read(RegPagesPeak, peak);
    env.stop_and_check(8000);
    foreach (env.model.run.truncated[k]) truncated++;
    $display("[%0d] %0d slices truncated, peak %0d pages", env.clock.cycle, truncated, peak[13:0]);
    bw_report::check(truncated != 0, "no slice was truncated");
    bw_report::check(peak[13:0] > 8000, $sformatf(
                     "PAGES_PEAK %0d, the buffer never filled", peak[13:0]));
    env.check_pages_idle();
    env.finish();
  end
endmodule
