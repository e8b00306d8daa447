// FIFO unit test

module tb_bw_fifo;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Shapes = 4;
  localparam real ClockPeriod = 1.667;
  localparam int unsigned WatchdogCycles = 100_000;

  logic clk;
  logic [Shapes-1:0] done;
  int unsigned errors[Shapes];
  int unsigned checks[Shapes];

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  bw_fifo_exerciser #(
      .DEPTH(1),
      .WIDTH(8),
      .LABEL("depth 1")
  ) u_depth1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  bw_fifo_exerciser #(
      .DEPTH(4),
      .WIDTH(16),
      .LABEL("depth 4")
  ) u_depth4 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  bw_fifo_exerciser #(
      .DEPTH(5),
      .WIDTH(33),
      .LABEL("depth 5")
  ) u_depth5 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  bw_fifo_exerciser #(
      .DEPTH(40),
      .WIDTH(64),
      .LABEL("depth 40")
  ) u_depth40 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  bw_shape_verdict #(
      .SHAPES(Shapes),
      .WATCHDOG_CYCLES(WatchdogCycles),
      .DEFAULT_NAME("tb_bw_fifo"),
      .WHAT("FIFO depths")
  ) u_verdict (
      .clk   (clk),
      .done  (done),
      .errors(errors),
      .checks(checks)
  );

endmodule
