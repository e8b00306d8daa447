// Two-grant round-robin arbiter

module bw_rr_arb2 #(
    parameter int unsigned N = 4,
    localparam int unsigned IndexW = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [N-1:0] req,
    input logic accept,

    output logic grant0_valid,
    output logic [IndexW-1:0] grant0_index,
    output logic grant1_valid,
    output logic [IndexW-1:0] grant1_index
);

  localparam logic [IndexW-1:0] LastIndex = IndexW'(N - 1);

  logic [IndexW-1:0] pointer_q;
  logic [N-1:0] at_or_after_pointer;
  logic [N-1:0] req_rest;
  logic [IndexW-1:0] last_index;

  // Find the first requester at or after the pointer, wrapping round
  function automatic logic [IndexW:0] first_from(input logic [N-1:0] requests,
                                                 input logic [N-1:0] upper_mask);
    logic [N-1:0] upper;
    logic found;
    logic upper_found;
    logic [IndexW-1:0] index;
    logic [IndexW-1:0] upper_index;

    upper = requests & upper_mask;
    found = 1'b0;
    upper_found = 1'b0;
    index = '0;
    upper_index = '0;
    for (int unsigned position = 0; position < N; position++) begin
      if (requests[position] && !found) begin
        found = 1'b1;
        index = IndexW'(position);
      end
      if (upper[position] && !upper_found) begin
        upper_found = 1'b1;
        upper_index = IndexW'(position);
      end
    end
    return {found, upper_found ? upper_index : index};
  endfunction

  always_comb begin
    for (int unsigned position = 0; position < N; position++) begin
      at_or_after_pointer[position] = IndexW'(position) >= pointer_q;
    end
  end

  // Pick two grants
  assign {grant0_valid, grant0_index} = first_from(req, at_or_after_pointer);

  always_comb begin
    req_rest = req;
    req_rest[grant0_index] = 1'b0;
  end

  assign {grant1_valid, grant1_index} = first_from(req_rest, at_or_after_pointer);

  // Move the pointer past the last grant taken
  assign last_index = grant1_valid ? grant1_index : grant0_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (accept && grant0_valid) begin
      pointer_q <= (last_index == LastIndex) ? '0 : last_index + 1'b1;
    end
  end

endmodule
