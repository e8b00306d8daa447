// Round-robin arbiter checker

module bw_rr_arb2_sva #(
    parameter int unsigned N = 4,
    localparam int unsigned IndexW = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic accept,
    input logic grant0_valid,
    input logic [IndexW-1:0] grant0_index,
    input logic [N-1:0] grant0_onehot,
    input logic grant1_valid,
    input logic [IndexW-1:0] grant1_index,
    input logic [N-1:0] grant1_onehot
);

  localparam int unsigned WaitW = $clog2(N + 1) + 1;

  logic [N-1:0][WaitW-1:0] wait_q;

  // Grants
  a_grant0_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant0_valid |-> 32'(grant0_index) < N && req[grant0_index])
  else bw_sva_pkg::fail($sformatf("%m"));

  a_grant1_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant1_valid |-> 32'(grant1_index) < N && req[grant1_index])
  else bw_sva_pkg::fail($sformatf("%m"));

  // One-hot grants name the same requester as the indexes
  a_grant0_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant0_onehot == (grant0_valid ? N'(1) << grant0_index : '0))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_grant1_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant1_onehot == (grant1_valid ? N'(1) << grant1_index : '0))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_grant1_with_grant0 :
  assert property (@(posedge clk) disable iff (!rst_n) grant1_valid |-> grant0_valid)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_grants_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant1_valid |-> grant1_index != grant0_index)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0 |-> grant0_valid) and($countones(
      req
  ) > 1 |-> grant1_valid))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Count accepted rounds that pass over a waiting requester
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int index = 0; index < N; index++) begin
        if (!req[index]) begin
          wait_q[index] <= '0;
        end else if (accept) begin
          if ((grant0_valid && 32'(grant0_index) == index) ||
              (grant1_valid && 32'(grant1_index) == index)) begin
            wait_q[index] <= '0;
          end else begin
            wait_q[index] <= wait_q[index] + 1'b1;
          end
        end
      end
    end
  end

  // A requester is granted within N accepted rounds
  for (genvar index = 0; index < N; index++) begin : g_starve
    a_no_starvation :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q[index]) < N)
    else bw_sva_pkg::fail($sformatf("%m"));
  end

endmodule

bind bw_rr_arb2 bw_rr_arb2_sva #(
    .N(N)
) u_bw_rr_arb2_sva (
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
