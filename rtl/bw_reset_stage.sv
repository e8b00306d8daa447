// Core reset stage

module bw_reset_stage #(
    parameter int unsigned STAGES = bw_pkg::ResetStages
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_stage_n
);

  logic [STAGES-1:0] stage_q;

  // Assert at once, release one flop per edge
  if (STAGES == 1) begin : g_one
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_q <= '0;
      end else begin
        stage_q <= 1'b1;
      end
    end
  end else begin : g_chain
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_q <= '0;
      end else begin
        stage_q <= {stage_q[STAGES-2:0], 1'b1};
      end
    end
  end

  assign rst_stage_n = stage_q[STAGES-1];

endmodule
