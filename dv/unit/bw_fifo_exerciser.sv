// FIFO exerciser

module bw_fifo_exerciser #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 16,
    parameter int unsigned CYCLES = 6000,
    parameter string LABEL = "fifo"
) (
    input logic clk,
    output logic done,
    output int unsigned errors,
    output int unsigned checks
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [CountW-1:0] count;

  logic [WIDTH-1:0] model[$];

  bw_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  task automatic expect_equal(input string what, input logic [63:0] observed,
                              input logic [63:0] expected);
    checks++;
    if (observed !== expected) begin
      errors++;
      $error("%s: %s is %0h, expected %0h", LABEL, what, observed, expected);
    end
  endtask

  // Compare every output with the model before the clock edge
  task automatic check_outputs();
    expect_equal("count", 64'(count), 64'(model.size()));
    expect_equal("in_ready", 64'(in_ready), 64'(model.size() < DEPTH));
    expect_equal("out_valid", 64'(out_valid), 64'(model.size() > 0));
    if (model.size() > 0) begin
      expect_equal("out_data", 64'(out_data), 64'(model[0]));
    end
  endtask

  `include "bw_tb_reset.svh"

  initial begin
    int unsigned push_percent;
    int unsigned pop_percent;
    bit push;
    bit pop;

    done = 1'b0;
    errors = 0;
    checks = 0;
    start_reset();
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    push_percent = 50;
    pop_percent = 50;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Change the traffic mix every 200 cycles
      if (cycle % 200 == 0) begin
        case ($urandom_range(
            3
        ))
          0: begin
            push_percent = 90;
            pop_percent  = 20;
          end
          1: begin
            push_percent = 20;
            pop_percent  = 90;
          end
          2: begin
            push_percent = 100;
            pop_percent  = 100;
          end
          default: begin
            push_percent = 50;
            pop_percent  = 50;
          end
        endcase
      end

      // Reset in mid-traffic now and then
      if (cycle % 1000 == 999) begin
        rst_n = 1'b0;
        model.delete();
        @(negedge clk);
        check_outputs();
        rst_n = 1'b1;
      end

      in_valid  = $urandom_range(99) < push_percent;
      in_data   = WIDTH'({$urandom(), $urandom()});
      out_ready = $urandom_range(99) < pop_percent;
      #0.1;
      check_outputs();

      push = in_valid && (model.size() < DEPTH);
      pop  = out_ready && (model.size() > 0);
      if (pop) begin
        void'(model.pop_front());
      end
      if (push) begin
        model.push_back(in_data);
      end
      @(negedge clk);
    end

    in_valid  = 1'b0;
    out_ready = 1'b0;
    #0.1;
    check_outputs();
    $display("%s: %0d checks, %0d errors", LABEL, checks, errors);
    done = 1'b1;
  end

endmodule
