// Verdict over exercised shapes

module bw_shape_verdict #(
    parameter int unsigned SHAPES = 1,
    parameter int unsigned WATCHDOG_CYCLES = 100_000,
    parameter string DEFAULT_NAME = "test",
    parameter string WHAT = "shapes"
) (
    input logic clk,
    input logic [SHAPES-1:0] done,
    input int unsigned errors[SHAPES],
    input int unsigned checks[SHAPES]
);

  string test_name;

  // Report start
  initial begin
    if (!$value$plusargs("TEST_NAME=%s", test_name)) begin
      test_name = DEFAULT_NAME;
    end
    $display("%s: running %0d %s", test_name, SHAPES, WHAT);
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "%s: watchdog expired after %0d cycles", test_name, WATCHDOG_CYCLES);
  end

  // Add up every shape once all are done
  initial begin
    int unsigned total_errors;
    int unsigned total_checks;

    wait (&done);
    total_errors = 0;
    total_checks = 0;
    for (int shape = 0; shape < SHAPES; shape++) begin
      total_errors += errors[shape];
      total_checks += checks[shape];
    end
    $display("%s: %0d checks, %0d errors", test_name, total_checks, total_errors);
    if (total_errors == 0 && total_checks > 0 && bw_sva_pkg::failures == 0) begin
      $display("TEST PASSED: %s", test_name);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %s", test_name);
    end
  end

endmodule
