// Uplink register slice miter for the last flag reset value

module equiv_miter
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [BeatW-1:0] in_data,
    input logic in_last,
    input logic out_ready,
    input logic us_slice_xoff_s1
);

  // Outputs of both copies
  typedef struct packed {
    logic in_ready;
    logic out_valid;
    logic [BeatW-1:0] out_data;
    logic out_last;
  } slice_out_t;

  slice_out_t gold_out;
  slice_out_t gate_out;

  bw_uplink_sched_slice gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (in_valid),
      .in_data        (in_data),
      .in_last        (in_last),
      .in_ready       (gold_out.in_ready),
      .out_valid      (gold_out.out_valid),
      .out_data       (gold_out.out_data),
      .out_last       (gold_out.out_last),
      .out_ready      (out_ready),
      .us_slice_xoff_s1(us_slice_xoff_s1)
  );

  bw_uplink_sched_slice_mutant gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (in_valid),
      .in_data        (in_data),
      .in_last        (in_last),
      .in_ready       (gate_out.in_ready),
      .out_valid      (gate_out.out_valid),
      .out_data       (gate_out.out_data),
      .out_last       (gate_out.out_last),
      .out_ready      (out_ready),
      .us_slice_xoff_s1(us_slice_xoff_s1)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Compare every output, and the last flag only with its valid as the uplink reads it
  always_comb begin
    if (started_q && rst_n) begin
      assert (gold_out.in_ready == gate_out.in_ready);
      assert (gold_out.out_valid == gate_out.out_valid);
      assert (gold_out.out_data == gate_out.out_data);
      assert (!gold_out.out_valid || gold_out.out_last == gate_out.out_last);
    end
  end

  // Bound the last flag difference to slots that hold no beat
  always_comb begin
    if (started_q && rst_n && gold.out_valid) begin
      assert (gold.slot_last_q[gold.head_q] == gate.slot_last_q[gold.head_q]);
    end
    if (started_q && rst_n && gold.skid_valid_q) begin
      assert (gold.slot_last_q[!gold.head_q] == gate.slot_last_q[!gold.head_q]);
    end
  end

endmodule
