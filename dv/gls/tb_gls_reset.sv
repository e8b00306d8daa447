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

  initial begin
    logic [31:0] data;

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
    repeat (WatchCycles) @(posedge harness.clk);

    // Read the identity register
    @(posedge harness.pclk);
    harness.apb.paddr  <= RegId;
    harness.apb.pwrite <= 1'b0;
    harness.apb.psel   <= 1'b1;
    @(posedge harness.pclk);
    harness.apb.penable <= 1'b1;
    do @(posedge harness.pclk); while (harness.apb.pready !== 1'b1);
    data = harness.apb.prdata;
    if (harness.apb.pslverr !== 1'b0 || data !== IdValue) begin
      $error("tb_gls_reset: ID read gave %h with PSLVERR %b", data, harness.apb.pslverr);
      errors++;
    end
    harness.apb.psel <= 1'b0;
    harness.apb.penable <= 1'b0;
    repeat (WatchCycles) @(posedge harness.clk);

    if (errors == 0) $display("TEST PASSED: tb_gls_reset");
    else $display("TEST FAILED: tb_gls_reset, %0d errors", errors);
    $finish;
  end
endmodule
