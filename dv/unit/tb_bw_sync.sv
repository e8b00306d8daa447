// Synchronizer unit test

module tb_bw_sync;

  timeunit 1ns; timeprecision 1ps;

  localparam real ClockPeriod = 1.667;
  localparam int unsigned Cycles = 2000;
  localparam logic [7:0] ResetValue = 8'hA5;

  logic clk;
  logic rst_n;
  logic [7:0] d;
  logic [7:0] q2;
  logic [7:0] q3;
  logic [7:0] history[$];

  int unsigned errors;
  int unsigned checks;
  string test_name;

  bw_sync #(
      .WIDTH(8),
      .STAGES(2),
      .RESET_VALUE(ResetValue)
  ) u_sync2 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q2)
  );

  bw_sync #(
      .WIDTH (8),
      .STAGES(3)
  ) u_sync3 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q3)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  task automatic expect_equal(input string what, input logic [7:0] observed,
                              input logic [7:0] expected);
    checks++;
    if (observed !== expected) begin
      errors++;
      $error("%s is %h, expected %h", what, observed, expected);
    end
  endtask

  // Compare q with d from STAGES edges earlier, or the reset value before that many edges
  task automatic check_delays(input int unsigned edges_since_reset);
    expect_equal("q of 2 stages", q2, (edges_since_reset >= 2) ? history[1] : ResetValue);
    expect_equal("q of 3 stages", q3, (edges_since_reset >= 3) ? history[2] : 8'h00);
  endtask

  initial begin
    int unsigned edges_since_reset;

    errors = 0;
    checks = 0;
    if (!$value$plusargs("TEST_NAME=%s", test_name)) begin
      test_name = "tb_bw_sync";
    end

    rst_n = 1'b0;
    d = 8'hFF;
    #(ClockPeriod * 3.3);
    $display("%s: reset values", test_name);
    expect_equal("q of 2 stages in reset", q2, ResetValue);
    expect_equal("q of 3 stages in reset", q3, 8'h00);

    $display("%s: %0d cycles of random input with resets", test_name, Cycles);
    @(negedge clk);
    rst_n = 1'b1;
    edges_since_reset = 0;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      d = 8'($urandom());
      @(posedge clk);
      history.push_front(d);
      if (history.size() > 4) begin
        void'(history.pop_back());
      end
      edges_since_reset++;
      @(negedge clk);
      check_delays(edges_since_reset);

      // Reset between edges, which must clear the outputs at once
      if (cycle % 300 == 299) begin
        #(ClockPeriod / 4);
        rst_n = 1'b0;
        #0.1;
        expect_equal("q of 2 stages after reset", q2, ResetValue);
        expect_equal("q of 3 stages after reset", q3, 8'h00);
        @(negedge clk);
        rst_n = 1'b1;
        edges_since_reset = 0;
      end
    end

    $display("%s: %0d checks, %0d errors", test_name, checks, errors);
    if (errors == 0 && checks > 0 && bw_sva_pkg::failures == 0) begin
      $display("TEST PASSED: %s", test_name);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %s", test_name);
    end
  end

endmodule
