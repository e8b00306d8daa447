// Core reset alone in mid-traffic

`timescale 1ps / 1ps

module tb_top_core_reset;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  initial begin
    bw_env env;
    tb_param_set_t set;
    bit [31:0] value;
    bit error;
    tb_time_t restart_time;

    env = new("tb_top_core_reset", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 400_000;
    env.start();

    // Stream on every link with four 128-tick slices open
    set = tb_default_set();
    set.slice_ticks = 128;
    set.window = 4;
    env.set_traffic(24'hFF_FFFF, 30.0, 1.0, 30.0, 1.0);
    env.set_skew(200, 4);
    env.start_run(set, 48'h0000_0300_0000, 32'd10);
    env.wait_ticks(8 * 128);

    // Reset the core while records leave, and access APB during the reset
    fork
      env.core_reset(300);
      begin
        env.wait_cycles(60);
        env.rc.access(1'b0, RegId, 32'h0, 4'h0, value, error);
        bw_report::check(error, "APB read during core reset got no PSLVERR");
        env.rc.access(1'b1, RegStageWindow, 32'd3, 4'hF, value, error);
        bw_report::check(error, "APB write during core reset got no PSLVERR");
      end
    join

    // Access in the first cycle after the reset ends
    env.rc.access(1'b0, RegId, 32'h0, 4'h0, value, error);
    bw_report::check(!error && value == 32'h4257_5453, $sformatf(
                     "first read after core reset: PSLVERR %0d, ID %08h", error, value));
    $display(
        "[%0d] first read after core reset: setup in cycle %0d, %0d after release, done in cycle %0d",
        env.clock.cycle, env.rc.setup_cycle, env.rc.setup_cycle - env.reset_release_cycle,
        env.rc.done_cycle);

    // Check that the core came back idle with its reset values
    env.rc.read(RegStatus, value);
    bw_report::check(value[0] == 0 && value[12:8] == 0, $sformatf("STATUS %08h after reset", value
                     ));
    env.check_pages_idle();
    env.rc.read(RegNewestSlice, value);
    bw_report::check(value == 0, $sformatf("NEWEST_SLICE %0d after reset", value));
    env.rc.read(RegStageWindow, value);
    bw_report::check(value == 8, $sformatf("STAGE_WINDOW %0d after reset", value));

    // Start a new run in the future while the links keep sending
    env.rc.staged = tb_default_set();
    set.window = 6;
    restart_time = env.clock.now + 400;
    env.rc.stage_set(set);
    begin
      bit accepted;
      int unsigned reason;
      env.rc.run_start(restart_time, 32'hFFFF_FFFE, accepted, reason);
      bw_report::check(accepted, $sformatf("restart refused with reason %0d", reason));
    end
    env.wait_ticks(10 * 128);
    env.stop_and_check();
    env.finish();
  end
endmodule
