// APB reset edges in mid-traffic

`timescale 1ps / 1ps

module tb_top_apb_reset_edges;
  import bw_tb_pkg::*;

  localparam int unsigned ResetPclkCycles = 12;
  localparam int unsigned AccessLimit = 40;
  localparam bit [31:0] IdValue = 32'h4257_5453;

  bw_tb_harness harness ();

  bw_env env;

  // Finish an APB transfer whose setup phase is already on the port
  task automatic complete_access(output bit [31:0] rdata, output bit error);
    int unsigned waited;
    @(posedge harness.pclk);
    harness.apb.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge harness.pclk);
      waited++;
    end while (!harness.apb.pready && waited < AccessLimit);
    rdata = harness.apb.prdata;
    error = harness.apb.pslverr || !harness.apb.pready;
    harness.apb.psel <= 1'b0;
    harness.apb.penable <= 1'b0;
    bw_report::check(harness.apb.pready, $sformatf(
                     "APB access got no PREADY in %0d pclk cycles", AccessLimit));
  endtask

  task automatic setup_access(bit write, bit [11:0] address, bit [31:0] data);
    harness.apb.psel <= 1'b1;
    harness.apb.penable <= 1'b0;
    harness.apb.pwrite <= write;
    harness.apb.paddr <= address;
    harness.apb.pwdata <= data;
    harness.apb.pstrb <= write ? 4'hF : 4'h0;
  endtask

  // Assert the APB reset for a number of pclk cycles, then release it at a
  // pclk edge together with the setup phase of the next access. A TRIGGER is
  // presented in every pclk cycle of the reset and in the first one after it.
  task automatic apb_reset_then(bit write, bit [11:0] address, bit [31:0] data,
                                output bit [31:0] rdata, output bit error);
    @(posedge harness.pclk);
    harness.apb.presetn <= 1'b0;
    $display("[%0d] APB reset asserted", env.clock.cycle);
    repeat (ResetPclkCycles) begin
      @(posedge harness.pclk);
      env.queue_streaming_trigger();
    end
    harness.apb.presetn <= 1'b1;
    env.queue_streaming_trigger();
    setup_access(write, address, data);
    complete_access(rdata, error);
    $display("[%0d] APB reset released, access in its first cycle: PSLVERR %0d", env.clock.cycle,
             error);
  endtask

  initial begin
    tb_param_set_t set;
    bit [31:0] value;
    bit [31:0] status_before;
    bit [31:0] status_after;
    bit [31:0] newest;
    bit [31:0] target;
    bit error;

    env = new("tb_top_apb_reset_edges", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 600_000;
    env.start();

    // Stream on every link with records in flight
    set = tb_default_set();
    set.slice_ticks = 128;
    set.window = 4;
    env.set_traffic(24'hFF_FFFF, 30.0, 1.0, 30.0, 1.0);
    env.set_skew(200, 4);
    env.start_run(set, 48'h0000_0400_0000, 32'd70);
    env.wait_ticks(6 * 128);

    // Read in the first cycle after an APB reset
    apb_reset_then(1'b0, RegId, 32'h0, value, error);
    bw_report::check(!error && value == IdValue, $sformatf(
                     "read in the first cycle after APB reset: PSLVERR %0d, ID %08h", error, value
                     ));

    // Write in the first cycle after an APB reset, and read it back
    env.wait_ticks(128);
    apb_reset_then(1'b1, RegStageHigh, 32'd6000, value, error);
    bw_report::check(!error, "write in the first cycle after APB reset got PSLVERR");
    env.rc.read(RegStageHigh, value);
    bw_report::check(value == 6000, $sformatf(
                     "STAGE_HIGH %0d after a write in the first cycle", value));

    // Present a write while the APB side is in reset, and expect no effect
    env.wait_ticks(128);
    @(posedge harness.pclk);
    harness.apb.presetn <= 1'b0;
    repeat (2) @(posedge harness.pclk);
    setup_access(1'b1, RegStageHigh, 32'd5000);
    @(posedge harness.pclk);
    harness.apb.penable <= 1'b1;
    repeat (ResetPclkCycles) @(posedge harness.pclk);
    harness.apb.psel <= 1'b0;
    harness.apb.penable <= 1'b0;
    @(posedge harness.pclk);
    harness.apb.presetn <= 1'b1;
    env.rc.read(RegStageHigh, value);
    bw_report::check(value == 6000, $sformatf(
                     "STAGE_HIGH %0d after a write presented during APB reset, expected 6000", value
                     ));
    env.rc.write(RegStageHigh, 32'd6144);

    // Cut a COMMIT off with the APB reset. It may act once or not at all.
    env.rc.read(RegCommitStatus, status_before);
    env.rc.read(RegNewestSlice, newest);
    target = newest + 30;
    @(posedge harness.pclk);
    setup_access(1'b1, RegCommit, target);
    @(posedge harness.pclk);
    harness.apb.penable <= 1'b1;
    harness.apb.presetn <= 1'b0;
    @(posedge harness.pclk);
    harness.apb.psel <= 1'b0;
    harness.apb.penable <= 1'b0;
    repeat (ResetPclkCycles) @(posedge harness.pclk);
    harness.apb.presetn <= 1'b1;
    env.wait_cycles(400);
    env.rc.read(RegCommitStatus, status_after);
    $display("[%0d] COMMIT_STATUS %08h before and %08h after a COMMIT cut off", env.clock.cycle,
             status_before, status_after);
    if (status_after != status_before) begin
      bw_report::check(
          status_after[2:1] == 2'b11 && status_after[31:16] == status_before[31:16] + 1, $sformatf(
          "COMMIT cut off by APB reset left COMMIT_STATUS %08h, expected acceptance of epoch %0d",
          status_after,
          status_before[31:16] + 1
          ));
      if (status_after[2]) env.model.commit_accepted(target, env.rc.staged);
    end

    // Let the run carry on, then account for every hit across the resets
    env.wait_ticks(8 * 128);
    env.rc.read(RegStatus, value);
    bw_report::check(value[0] == 1, "run stopped by an APB reset");
    env.stop_and_check();
    env.check_triggers_ignored();
    env.finish();
  end
endmodule
