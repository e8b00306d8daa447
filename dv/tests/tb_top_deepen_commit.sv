// Deeper window committed for the next slice

`timescale 1ps / 1ps

module tb_top_deepen_commit;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    bit accepted;
    int unsigned reason;
    bit [31:0] newest;
    longint unsigned start_time;

    if (!$value$plusargs("START=%h", start_time)) start_time = 48'h0000_0001_0000;
    env = new("tb_top_deepen_commit", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 600_000;
    env.start();

    // Start with a window of two, heavy traffic on every link
    set = tb_default_set();
    set.slice_ticks = 256;
    set.window = 2;
    env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
    env.set_skew(20, 1);
    $display("start time %h", start_time);
    env.start_run(set, start_time, 32'd100);
    env.wait_ticks(100);

    // Commit window 8 for the next slice, which then opens at once while hits of the first two flow
    env.rc.stage_window(8);
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + 1, accepted, reason);
    bw_report::check(accepted, $sformatf("commit refused with reason %0d", reason));
    env.wait_ticks(1500);
    env.stop_and_check();
    env.check_no_loss();
    env.check_pages_idle();

    // Print the page counts once the run has drained
    begin
      bit [31:0] used;
      bit [31:0] free;
      bit [31:0] lost;
      env.rc.read(RegPagesUsed, used);
      env.rc.read(RegPagesFree, free);
      env.rc.read(RegPagesLost, lost);
      $display("after drain: PAGES_USED %0d PAGES_FREE %0d PAGES_LOST %0d", used, free, lost);
    end
    env.finish();
  end
endmodule
