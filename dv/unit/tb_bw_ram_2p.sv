// Two-port RAM wrapper unit test

module tb_bw_ram_2p;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Shapes = 3;
  localparam real ClockPeriod = 1.667;
  localparam int unsigned WatchdogCycles = 100_000;

  logic clk;
  logic rst_n;
  logic [Shapes-1:0] done;
  int unsigned errors[Shapes];
  int unsigned checks[Shapes];

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  // Hold reset for the first two cycles
  initial begin
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  end

  // Flops, one macro with four bits in flops beside it, and two rows of two macro columns
  bw_ram_2p_exerciser #(
      .DEPTH(32),
      .WIDTH(20),
      .LABEL("flops 32x20")
  ) u_flops (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  bw_ram_2p_exerciser #(
      .DEPTH(128),
      .WIDTH(68),
      .LABEL("macro 128x68")
  ) u_receiver (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  bw_ram_2p_exerciser #(
      .DEPTH(256),
      .WIDTH(100),
      .LABEL("rows 256x100")
  ) u_rows (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  bw_shape_verdict #(
      .SHAPES(Shapes),
      .WATCHDOG_CYCLES(WatchdogCycles),
      .DEFAULT_NAME("tb_bw_ram_2p"),
      .WHAT("RAM shapes")
  ) u_verdict (
      .clk   (clk),
      .done  (done),
      .errors(errors),
      .checks(checks)
  );

endmodule
