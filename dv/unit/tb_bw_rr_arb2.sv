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
  string test_name;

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

  initial begin
    if (!$value$plusargs("TEST_NAME=%s", test_name)) begin
      test_name = "tb_bw_rr_arb2";
    end
    $display("%s: running %0d arbiter sizes", test_name, Shapes);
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
