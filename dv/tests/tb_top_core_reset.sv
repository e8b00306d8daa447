// Core reset alone in mid-traffic

`timescale 1ps / 1ps

module tb_top_core_reset;
  import bw_tb_pkg::*;

  localparam int unsigned EarlyLink = 6;
  localparam int unsigned FirstLink = 17;

  bw_tb_harness harness ();

  // Present a read at the first pclk edge after clk edge 4, counting from the
  // first clk edge after rst_n rises
  task automatic first_access_after_release(output bit [31:0] rdata, output bit error,
                                            output time setup_time, output time edge4_time);
    int unsigned waited;
    repeat (4) @(posedge harness.clk);
    edge4_time = $time;
    harness.apb.psel <= 1'b1;
    harness.apb.penable <= 1'b0;
    harness.apb.pwrite <= 1'b0;
    harness.apb.paddr <= RegId;
    harness.apb.pstrb <= 4'h0;
    @(posedge harness.pclk);
    setup_time = $time;
    harness.apb.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge harness.pclk);
      waited++;
    end while (!harness.apb.pready && waited < 40);
    rdata = harness.apb.prdata;
    error = harness.apb.pslverr || !harness.apb.pready;
    harness.apb.psel <= 1'b0;
    harness.apb.penable <= 1'b0;
  endtask

  initial begin
    bw_env env;
    tb_param_set_t set;
    bit [31:0] value;
    bit error;
    tb_time_t restart_time;
    time setup_time;
    time edge4_time;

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

    // Silence two links, whose ports the release script takes over
    env.fe[EarlyLink].silence(env.clock.now);
    env.fe[FirstLink].silence(env.clock.now);
    env.script_release(EarlyLink, FirstLink, 1'b0);

    // Reset the core while records leave, and access APB during the reset and
    // in the first pclk cycle after the core leaves reset at edge 4
    fork
      env.core_reset(300);
      begin
        env.wait_cycles(60);
        env.rc.access(1'b0, RegId, 32'h0, 4'h0, value, error);
        bw_report::check(error, "APB read during core reset got no PSLVERR");
        env.rc.access(1'b1, RegStageWindow, 32'd3, 4'hF, value, error);
        bw_report::check(error, "APB write during core reset got no PSLVERR");
      end
      begin
        @(posedge harness.ctl.rst_n);
        bw_report::check(!harness.apb.psel, "access during the reset still open at the release");
        first_access_after_release(value, error, setup_time, edge4_time);
      end
    join
    bw_report::check(!error && value == 32'h4257_5453, $sformatf(
                     "first read after core reset: PSLVERR %0d, ID %08h", error, value));
    bw_report::check(setup_time > edge4_time, "first read sampled before edge 4");
    $display("[%0d] first read after core reset: setup sampled %0t after edge 4", env.clock.cycle,
             setup_time - edge4_time);

    // Check the link words and timing messages presented at edges 4 and 5
    env.check_release(EarlyLink, FirstLink, 1'b0);

    // Check that the core came back idle with its reset values
    env.rc.read(RegStatus, value);
    bw_report::check(value[0] == 0 && value[12:8] == 0, $sformatf("STATUS %08h after reset", value
                     ));
    env.check_pages_idle();
    env.rc.read(RegNewestSlice, value);
    bw_report::check(value == 0, $sformatf("NEWEST_SLICE %0d after reset", value));
    env.rc.read(RegStageWindow, value);
    bw_report::check(value == 8, $sformatf("STAGE_WINDOW %0d after reset", value));

    // Clear the scripted receivers with a second reset. The two links send again
    // only after a TIME message, because their lock preamble comes in one burst
    // and local time is not loaded before that message or the next START.
    env.core_reset(40);
    env.fe[EarlyLink].resume(env.clock.now + 2 * env.time_interval);
    env.fe[FirstLink].resume(env.clock.now + 2 * env.time_interval);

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
