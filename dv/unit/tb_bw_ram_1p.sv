// RAM wrapper unit test

module tb_bw_ram_1p;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Shapes = 5;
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

  // Flops, one macro, a 15-macro page bank, two macro rows, and 256-deep macros three deep
  bw_ram_1p_exerciser #(
      .DEPTH(64),
      .WIDTH(32),
      .LABEL("flops 64x32")
  ) u_flops (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  bw_ram_1p_exerciser #(
      .DEPTH(2048),
      .WIDTH(39),
      .LABEL("macro 2048x39")
  ) u_descriptor (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  bw_ram_1p_exerciser #(
      .DEPTH(2048),
      .WIDTH(576),
      .LABEL("bank 2048x576")
  ) u_bank (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  bw_ram_1p_exerciser #(
      .DEPTH(4096),
      .WIDTH(39),
      .LABEL("rows 4096x39")
  ) u_rows (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  bw_ram_1p_exerciser #(
      .DEPTH(768),
      .WIDTH(54),
      .LABEL("chain 768x54")
  ) u_chain (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  bw_shape_verdict #(
      .SHAPES(Shapes),
      .WATCHDOG_CYCLES(WatchdogCycles),
      .DEFAULT_NAME("tb_bw_ram_1p"),
      .WHAT("RAM shapes")
  ) u_verdict (
      .clk   (clk),
      .done  (done),
      .errors(errors),
      .checks(checks)
  );

endmodule
