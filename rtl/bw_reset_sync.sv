// Reset synchronizer

module bw_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic arst_n,
    output logic rst_n_sync
);

  logic [STAGES-1:0] stage_q;

  if (STAGES < 2) begin : g_bad_stages
    $error("bw_reset_sync: STAGES must be at least 2");
  end

  // Assert at once, release after STAGES edges
  always_ff @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_sync = stage_q[STAGES-1];

endmodule
