// Top-level testbench harness

`timescale 1ps / 1ps

module bw_tb_harness;
  import bw_pkg::*;

  localparam time ClkHalfPeriod = 833ps;
  localparam int unsigned DefaultPclkPeriodPs = 10300;

  logic clk;
  logic pclk;
  time pclk_period;

  // Generate clocks
  initial begin
    clk = 1'b0;
    forever #(ClkHalfPeriod) clk = ~clk;
  end

  // Take the pclk period from +PCLK_PERIOD_PS, in whole picoseconds
  initial begin
    int unsigned period_ps;
    if (!$value$plusargs("PCLK_PERIOD_PS=%d", period_ps)) begin
      period_ps = DefaultPclkPeriodPs;
    end
    if (period_ps < 2 || period_ps % 2 != 0) begin
      $fatal(1, "PCLK_PERIOD_PS=%0d is not an even number of picoseconds", period_ps);
    end
    pclk_period = period_ps * 1ps;
    $display("harness: pclk period %0d ps, clk period %0d ps", period_ps, 2 * ClkHalfPeriod / 1ps);
    pclk = 1'b0;
    #(1700ps);
    forever #(pclk_period / 2) pclk = ~pclk;
  end

  bw_phy_if phy (.clk(clk));
  bw_uplink_if up (.clk(clk));
  bw_timing_if tim (.clk(clk));
  bw_apb_if apb (.pclk(pclk));
  bw_ctl_if ctl (.clk(clk));

  // Park inputs until the environment drives them
  initial begin
    ctl.rst_n = 1'b1;
    apb.presetn = 1'b1;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;
    phy.valid = '0;
    phy.data = '0;
    phy.ctrl = '0;
    tim.valid = 1'b0;
    tim.kind = 1'b0;
    tim.timestamp = '0;
    up.tready = '0;
    up.xoff = '0;

    // Make a falling edge so that the asynchronous resets act before the first clock
    #(100ps);
    ctl.rst_n   = 1'b0;
    apb.presetn = 1'b0;
  end

  bw_tsb_top dut (
      .clk          (clk),
      .rst_n        (ctl.rst_n),
      .pclk         (pclk),
      .presetn      (apb.presetn),
      .phy_rx_valid (phy.valid),
      .phy_rx_data  (phy.data),
      .phy_rx_ctrl  (phy.ctrl),
      .fe_hold      (phy.hold),
      .tim_valid    (tim.valid),
      .tim_kind     (tim.kind),
      .tim_timestamp(tim.timestamp),
      .up_tdata     (up.tdata),
      .up_tvalid    (up.tvalid),
      .up_tlast     (up.tlast),
      .up_tready    (up.tready),
      .up_xoff      (up.xoff),
      .paddr        (apb.paddr),
      .psel         (apb.psel),
      .penable      (apb.penable),
      .pwrite       (apb.pwrite),
      .pwdata       (apb.pwdata),
      .pstrb        (apb.pstrb),
      .pprot        (apb.pprot),
      .prdata       (apb.prdata),
      .pready       (apb.pready),
      .pslverr      (apb.pslverr),
      .irq          (apb.irq)
  );

  bw_tb_cover cover_points (.clk(clk));
endmodule
