// Round-robin arbiter exerciser

module bw_rr_arb2_exerciser #(
    parameter int unsigned N = 4,
    parameter int unsigned CYCLES = 5000,
    parameter string LABEL = "arb"
) (
    input logic clk,
    output logic done,
    output int unsigned errors,
    output int unsigned checks
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned IndexW = (N > 1) ? $clog2(N) : 1;

  logic rst_n;
  logic [N-1:0] req;
  logic accept;
  logic grant0_valid;
  logic [IndexW-1:0] grant0_index;
  logic [N-1:0] grant0_onehot;
  logic grant1_valid;
  logic [IndexW-1:0] grant1_index;
  logic [N-1:0] grant1_onehot;

  bw_rr_arb2 #(
      .N(N)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (req),
      .accept       (accept),
      .grant0_valid (grant0_valid),
      .grant0_index (grant0_index),
      .grant0_onehot(grant0_onehot),
      .grant1_valid (grant1_valid),
      .grant1_index (grant1_index),
      .grant1_onehot(grant1_onehot)
  );

  task automatic expect_equal(input string what, input int observed, input int expected);
    checks++;
    if (observed != expected) begin
      errors++;
      $error("%s: %s is %0d, expected %0d (req %b)", LABEL, what, observed, expected, req);
    end
  endtask

  // A one-hot grant has the expected requester's bit alone, or no bit without that grant
  task automatic expect_onehot(input string what, input logic [N-1:0] observed,
                               input int expected_grants[$], input int rank);
    logic [N-1:0] expected;
    expected = '0;
    if (expected_grants.size() > rank) expected[expected_grants[rank]] = 1'b1;
    checks++;
    if (observed != expected) begin
      errors++;
      $error("%s: %s is %b, expected %b (req %b)", LABEL, what, observed, expected, req);
    end
  endtask

  `include "bw_tb_reset.svh"

  initial begin
    int unsigned pointer;
    int unsigned density;
    int expected_grants[$];
    int unsigned served[N];
    int unsigned accepts;

    done = 1'b0;
    errors = 0;
    checks = 0;
    start_reset();
    req = '0;
    accept = 1'b0;
    pointer = 0;
    density = 50;
    accepts = 0;
    foreach (served[index]) served[index] = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 250 == 0) begin
        density = $urandom_range(100);
      end

      // Reset in mid-traffic, then request in the first cycle after it
      if (cycle % 1700 == 1699) begin
        rst_n   = 1'b0;
        pointer = 0;
        @(negedge clk);
        rst_n = 1'b1;
      end

      for (int index = 0; index < N; index++) begin
        req[index] = $urandom_range(99) < density;
      end
      accept = $urandom_range(99) < 70;
      #0.1;

      // Walk round from the pointer for the first two requesters
      expected_grants.delete();
      for (int step = 0; step < N; step++) begin
        int unsigned index;
        index = (pointer + step) % N;
        if (req[index] && expected_grants.size() < 2) begin
          expected_grants.push_back(index);
        end
      end

      expect_equal("grant0_valid", int'(grant0_valid), int'(expected_grants.size() > 0));
      expect_equal("grant1_valid", int'(grant1_valid), int'(expected_grants.size() > 1));
      if (expected_grants.size() > 0) begin
        expect_equal("grant0_index", int'(grant0_index), expected_grants[0]);
      end
      if (expected_grants.size() > 1) begin
        expect_equal("grant1_index", int'(grant1_index), expected_grants[1]);
      end
      expect_onehot("grant0_onehot", grant0_onehot, expected_grants, 0);
      expect_onehot("grant1_onehot", grant1_onehot, expected_grants, 1);

      if (accept && expected_grants.size() > 0) begin
        pointer = (expected_grants[$] + 1) % N;
        accepts++;
        foreach (expected_grants[grant]) served[expected_grants[grant]]++;
      end
      @(negedge clk);
    end

    // Everyone requesting all the time must share the grants evenly
    req = '1;
    accept = 1'b1;
    foreach (served[index]) served[index] = 0;
    for (int cycle = 0; cycle < 4 * N; cycle++) begin
      #0.1;
      if (grant0_valid) served[grant0_index]++;
      if (grant1_valid) served[grant1_index]++;
      @(negedge clk);
    end
    foreach (served[index]) begin
      expect_equal($sformatf("grants to %0d under full load", index), int'(served[index]),
                   (N > 1) ? 8 : 4);
    end

    req = '0;
    accept = 1'b0;
    $display("%s: %0d checks, %0d errors, %0d accepted rounds", LABEL, checks, errors, accepts);
    done = 1'b1;
  end

endmodule
