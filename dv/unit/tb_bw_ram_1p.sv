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
  string test_name;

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

  // Report start
  initial begin
    if (!$value$plusargs("TEST_NAME=%s", test_name)) begin
      test_name = "tb_bw_ram_1p";
    end
    $display("%s: running %0d RAM shapes", test_name, Shapes);
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "%s: watchdog expired after %0d cycles", test_name, WatchdogCycles);
  end

  initial begin
    int unsigned total_errors;
    int unsigned total_checks;

    wait (&done);
    total_errors = 0;
    total_checks = 0;
    for (int shape = 0; shape < Shapes; shape++) begin
      total_errors += errors[shape];
      total_checks += checks[shape];
    end
    $display("%s: %0d checks, %0d errors", test_name, total_checks, total_errors);
    if (total_errors == 0 && total_checks > 0) begin
      $display("TEST PASSED: %s", test_name);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %s", test_name);
    end
  end

endmodule
