// Start from a random initial state under a tight watchdog

`timescale 1ps / 1ps

module tb_top_random_init;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    bit [31:0] value;

    env = new("tb_top_random_init", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 150_000;
    env.start();

    // Check that reset alone brought every register to its reset value
    env.rc.read(RegStatus, value);
    bw_report::check(value == 0, $sformatf("STATUS %08h after reset", value));
    env.check_pages_idle();
    env.rc.read(RegCommitStatus, value);
    bw_report::check(value == 0, $sformatf("COMMIT_STATUS %08h after reset", value));
    env.rc.read(RegIrqStatus, value);
    bw_report::check(value == 0, $sformatf("IRQ_STATUS %08h after reset", value));

    // Run a short stream on every link
    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 4;
    env.set_traffic(24'hFF_FFFF, 16.0, 1.0, 16.0, 1.0);
    env.set_skew(100, 2);
    env.start_run(set, 48'h0000_0000_5000, 32'd3);
    env.wait_ticks(12 * 64);
    env.stop_and_check();
    env.finish();
  end
endmodule
