// Round-robin arbiter unit test

module tb_bw_rr_arb2;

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

  bw_rr_arb2_exerciser #(
      .N(24),
      .LABEL("24 links")
  ) u_links (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  bw_rr_arb2_exerciser #(
      .N(5),
      .LABEL("5 requesters")
  ) u_five (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  bw_rr_arb2_exerciser #(
      .N(4),
      .LABEL("4 requesters")
  ) u_four (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  bw_rr_arb2_exerciser #(
      .N(2),
      .LABEL("2 requesters")
  ) u_two (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  bw_shape_verdict #(
      .SHAPES(Shapes),
      .WATCHDOG_CYCLES(WatchdogCycles),
      .DEFAULT_NAME("tb_bw_rr_arb2"),
      .WHAT("arbiter sizes")
  ) u_verdict (
      .clk   (clk),
      .done  (done),
      .errors(errors),
      .checks(checks)
  );

endmodule
