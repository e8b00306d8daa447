// Buffer round-robin arbiter

module bw_buffer_mgr_arb #(
    parameter int unsigned N = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic [N-1:0] req,
    output logic [N-1:0] grant
);

  logic [N-1:0] priority_q;
  logic [N-1:0] req_upper;
  logic [N-1:0] grant_upper;
  logic [N-1:0] grant_any;

  // Split requests at the priority pointer
  assign req_upper = req & ~(priority_q - 1'b1);

  assign grant_upper = req_upper & (~req_upper + 1'b1);
  assign grant_any = req & (~req + 1'b1);
  assign grant = (req_upper != '0) ? grant_upper : grant_any;

  // Rotate priority past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_q <= N'(1);
    end else if (grant != '0) begin
      priority_q <= {grant[N-2:0], grant[N-1]};
    end
  end

endmodule
