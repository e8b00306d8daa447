// Gate-level streaming run with one commit

`timescale 1ps / 1ps

module tb_gls_stream;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    bit [31:0] value;
    bit [31:0] newest;
    bit accepted;
    int unsigned reason;

    env = new("tb_gls_stream", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 60_000;
    env.progress_cycles = 1_000;
    env.start();

    // Read the identity register
    env.rc.read(RegId, value);
    bw_report::check(value == 32'h4257_5453, $sformatf("ID %08h", value));

    // Stream 64-tick slices from four links over two uplinks
    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 2;
    set.uplinks = 2;
    env.set_traffic(24'h00_0C03, 8.0, 1.0, 4.0, 1.0);
    env.start_run(set, 48'h0000_0000_2000, 32'd100);
    env.wait_ticks(192);

    // Commit 32-tick slices two slices ahead
    env.rc.stage_slice_ticks(32);
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + 2, accepted, reason);
    bw_report::check(accepted, $sformatf("commit refused with reason %0d", reason));
    env.rc.wait_epoch(1);
    $display("[%0d] tb_gls_stream: epoch 1 in force", env.clock.cycle);
    env.wait_ticks(128);

    // Stop, drain and check every record against the model
    env.stop_and_check();
    env.finish();
  end
endmodule
