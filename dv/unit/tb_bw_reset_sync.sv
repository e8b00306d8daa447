// Reset synchronizer unit test

module tb_bw_reset_sync;

  timeunit 1ns; timeprecision 1ps;

  localparam real ClockPeriod = 1.667;
  localparam int unsigned Trials = 200;

  logic clk;
  logic arst_n;
  logic rst_n_sync2;
  logic rst_n_sync4;

  int unsigned errors;
  int unsigned checks;
  string test_name;

  bw_reset_sync #(
      .STAGES(2)
  ) u_sync2 (
      .clk       (clk),
      .arst_n    (arst_n),
      .rst_n_sync(rst_n_sync2)
  );

  bw_reset_sync #(
      .STAGES(4)
  ) u_sync4 (
      .clk       (clk),
      .arst_n    (arst_n),
      .rst_n_sync(rst_n_sync4)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  task automatic expect_level(input string what, input logic observed, input logic expected);
    checks++;
    if (observed !== expected) begin
      errors++;
      $error("%s is %b, expected %b", what, observed, expected);
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    if (!$value$plusargs("TEST_NAME=%s", test_name)) begin
      test_name = "tb_bw_reset_sync";
    end

    arst_n = 1'b0;
    #(ClockPeriod * 2.3);
    expect_level("2-stage output in reset", rst_n_sync2, 1'b0);
    expect_level("4-stage output in reset", rst_n_sync4, 1'b0);

    $display("%s: %0d release and assert trials", test_name, Trials);
    for (int trial = 0; trial < Trials; trial++) begin
      int unsigned hold_cycles;

      // Release away from the edge and count edges to the output
      @(negedge clk);
      arst_n = 1'b1;
      for (int edge_count = 1; edge_count <= 5; edge_count++) begin
        @(posedge clk);
        #0.1;
        expect_level($sformatf("2-stage output %0d edges after release", edge_count), rst_n_sync2,
                     edge_count >= 2);
        expect_level($sformatf("4-stage output %0d edges after release", edge_count), rst_n_sync4,
                     edge_count >= 4);
      end

      // Assert without a clock edge, sometimes as a short pulse
      hold_cycles = $urandom_range(3);
      #($urandom_range(800) / 1000.0);
      arst_n = 1'b0;
      #0.05;
      expect_level("2-stage output at assertion", rst_n_sync2, 1'b0);
      expect_level("4-stage output at assertion", rst_n_sync4, 1'b0);
      if (hold_cycles == 0) begin
        #0.2;
        arst_n = 1'b1;
        #0.1;
        expect_level("2-stage output after a short pulse", rst_n_sync2, 1'b0);
        arst_n = 1'b0;
      end
      repeat (hold_cycles) @(posedge clk);
      #0.1;
      expect_level("2-stage output held in reset", rst_n_sync2, 1'b0);
      expect_level("4-stage output held in reset", rst_n_sync4, 1'b0);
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
