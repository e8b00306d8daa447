// Smoke test: one link end to end

`timescale 1ps / 1ps

module tb_top_smoke;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    bit accepted;
    int unsigned reason;
    bit [31:0] value;

    env = new("tb_top_smoke", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 200_000;
    env.scoreboard.debug_records = 20;
    env.start();

    // Read the identity registers
    env.rc.read(RegId, value);
    bw_report::check(value == 32'h4257_5453, $sformatf("ID %08h", value));
    env.rc.read(RegVersion, value);
    bw_report::check(value == 32'h0001_0000, $sformatf("VERSION %08h", value));

    // Configure a short window on one link
    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 2;
    set.uplinks = 2;
    env.rc.stage_set(set);
    env.set_traffic(24'h00_0020, 8.0, 1.0, 4.0, 1.0);
    env.rc.run_start(48'h0000_0000_2000, 32'd100, accepted, reason);
    bw_report::check(accepted, $sformatf("run start refused with reason %0d", reason));
    env.start_links(48'h0000_0000_2000);

    // Run a few slices, then stop and drain
    env.wait_ticks(400);
    env.quiesce_links();
    env.rc.run_stop();
    env.rc.wait_drained();
    env.check_run_complete();
    env.check_counters();
    env.finish();
  end
endmodule
