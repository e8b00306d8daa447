// Gate-level reset from an unknown state

`timescale 1ps / 1ps

module tb_gls_reset;
  import bw_tb_pkg::*;

  localparam int unsigned ResetCycles = 40;
  localparam int unsigned WatchCycles = 300;
  localparam bit [31:0] IdValue = 32'h4257_5453;

  bw_tb_harness harness ();

  int unsigned errors;
  bit watching;
  bit [5:0] reported;

  // Flag each control output once, the first time it is unknown
  task automatic check_known(string when);
    logic [5:0] unknown;
    string names[6] = '{"fe_hold", "up_tvalid", "up_tlast", "pready", "pslverr", "irq"};
    unknown[0] = $isunknown(harness.phy.hold);
    unknown[1] = $isunknown(harness.up.tvalid);
    unknown[2] = $isunknown(harness.up.tlast);
    unknown[3] = $isunknown(harness.apb.pready);
    unknown[4] = $isunknown(harness.apb.pslverr);
    unknown[5] = $isunknown(harness.apb.irq);
    for (int i = 0; i < 6; i++) begin
      if (unknown[i] && !reported[i]) begin
        $error("tb_gls_reset: %s is unknown %s", names[i], when);
        reported[i] = 1'b1;
        errors++;
      end
    end
  endtask

  // Watch the outputs at every clock edge once reset is released
  always @(negedge harness.clk) begin
    if (watching) check_known("after reset");
  end

  always @(negedge harness.pclk) begin
    if (watching) check_known("after reset");
  end

  // Read a register, with the setup phase driven now
  task automatic apb_read(input bit [11:0] address, output logic [31:0] data, output logic error);
    harness.apb.paddr  <= address;
    harness.apb.pwrite <= 1'b0;
    harness.apb.psel   <= 1'b1;
    @(posedge harness.pclk);
    harness.apb.penable <= 1'b1;
    do @(posedge harness.pclk); while (harness.apb.pready !== 1'b1);
    data  = harness.apb.prdata;
    error = harness.apb.pslverr;
    harness.apb.psel <= 1'b0;
    harness.apb.penable <= 1'b0;
  endtask

  initial begin
    logic [31:0] data;
    logic error;

    // The harness asserts both resets at 100 ps, before the first edge
    $display("tb_gls_reset: both resets asserted from an unknown state");
    repeat (ResetCycles) @(posedge harness.clk);

    // Check the values that reset defines
    if (harness.phy.hold !== '1) begin
      $error("tb_gls_reset: fe_hold is %h in reset, not all ones", harness.phy.hold);
      errors++;
    end
    if (harness.up.tvalid !== '0) begin
      $error("tb_gls_reset: up_tvalid is %b in reset", harness.up.tvalid);
      errors++;
    end

    // Release both resets and watch the control outputs
    @(negedge harness.clk);
    harness.ctl.rst_n = 1'b1;
    harness.apb.presetn = 1'b1;
    watching = 1'b1;
    $display("tb_gls_reset: resets released at %0t", $time);

    // Present a TRIGGER at edges 4 and 5, edge 1 being the first clk edge after
    // the release, and set up a read of ID for the first pclk edge after edge 4
    repeat (3) @(posedge harness.clk);
    harness.tim.kind <= 1'b1;
    harness.tim.timestamp <= 24'h60_0000;
    harness.tim.valid <= 1'b1;
    @(posedge harness.clk);
    fork
      begin
        @(posedge harness.clk);
        harness.tim.valid <= 1'b0;
      end
      apb_read(RegId, data, error);
    join
    if (error !== 1'b0 || data !== IdValue) begin
      $error("tb_gls_reset: ID read after edge 4 gave %h with PSLVERR %b", data, error);
      errors++;
    end
    repeat (WatchCycles) @(posedge harness.clk);

    // Only the TRIGGER at edge 5 is taken, and with no run it is ignored
    @(posedge harness.pclk);
    apb_read(RegTrigIgnored, data, error);
    if (error !== 1'b0 || data !== 32'd1) begin
      $error("tb_gls_reset: TRIG_IGNORED reads %0d with PSLVERR %b, expected 1", data, error);
      errors++;
    end
    $display("tb_gls_reset: ID read after edge 4 and TRIG_IGNORED %0d", data);
    repeat (WatchCycles) @(posedge harness.clk);

    if (errors == 0) $display("TEST PASSED: tb_gls_reset");
    else $display("TEST FAILED: tb_gls_reset, %0d errors", errors);
    $finish;
  end
endmodule
