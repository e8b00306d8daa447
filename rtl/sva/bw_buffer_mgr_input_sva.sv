// Buffer input register checker

module bw_buffer_mgr_input_sva #(
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic in_ready,
    input logic out_valid,
    input logic [WIDTH-1:0] out_data,
    input logic out_ready,
    input logic [1:0][WIDTH-1:0] out_entries,
    input logic out_index,

    input logic [1:0] count_q,
    input logic ready_q
);

  logic [WIDTH-1:0] expected_q[$];
  logic order_wrong;

  // Ready comes from its own flop and is low exactly when both entries are full
  a_ready_is_flop :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == ready_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && count_q != 2'd2 |-> ready_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= 2'd2)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == 2'd2 |-> !in_ready)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Words leave in the order they arrived
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q.delete();
    end else begin
      if (out_valid && out_ready && expected_q.size() != 0) begin
        void'(expected_q.pop_front());
      end
      if (in_valid && in_ready) begin
        expected_q.push_back(in_data);
      end
    end
  end

  always_comb begin
    order_wrong = 1'b0;
    if (out_valid) begin
      order_wrong = expected_q.size() == 0 || out_data != expected_q[0];
    end
  end

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_wrong)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The entry under the read pointer is the word offered
  a_entry_offered :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_entries[out_index] == out_data)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) == expected_q.size())
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_buffer_mgr_input bw_buffer_mgr_input_sva #(
    .WIDTH(WIDTH)
) u_bw_buffer_mgr_input_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_data    (in_data),
    .in_ready   (in_ready),
    .out_valid  (out_valid),
    .out_data   (out_data),
    .out_ready  (out_ready),
    .out_entries(out_entries),
    .out_index  (out_index),
    .count_q    (count_q),
    .ready_q    (ready_q)
);
