// Unit reset stage model

module bw_reset_stage_model #(
    parameter int unsigned STAGES = bw_pkg::ResetStages
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [STAGES-1:0] stage,
    output logic              local_rst_n
);

  // Clear at once, release one stage per edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= STAGES'({stage, 1'b1});
    end
  end

  assign local_rst_n = stage[STAGES-1];

endmodule
