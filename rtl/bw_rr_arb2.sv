// Two-grant round-robin arbiter

module bw_rr_arb2
  import bw_pkg::*;
#(
    parameter int unsigned N = 4,
    localparam int unsigned IndexW = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [N-1:0] req,
    input logic accept,

    output logic grant0_valid,
    output logic [IndexW-1:0] grant0_index,
    output logic [N-1:0] grant0_onehot,
    output logic grant1_valid,
    output logic [IndexW-1:0] grant1_index,
    output logic [N-1:0] grant1_onehot
);

  // Positions at or after the round-robin pointer, kept as a mask so the search starts from a
  // flop and the update needs no index arithmetic
  logic [N-1:0] at_or_after_pointer_q;
  logic [N-1:0] at_or_after_pointer_d;
  logic [N-1:0] last_prefix;
  logic [N-1:0] req_upper;
  logic [N-1:0] req_lower;
  logic [N-1:0] upper_first;
  logic [N-1:0] upper_second;
  logic [N-1:0] lower_first;
  logic [N-1:0] lower_second;
  logic [N-1:0] upper_one_prefix;
  logic [N-1:0] upper_two_prefix;
  logic [N-1:0] lower_one_prefix;
  logic [N-1:0] lower_two_prefix;
  logic upper_any;
  logic upper_two;
  logic lower_any;
  logic lower_two;

  // Stop at elaboration where the shared one-hot encode is too narrow
  if (N > SearchW) begin : g_too_wide
    $error("bw_rr_arb2: N = %0d is wider than the one-hot search", N);
  end

  // Mark the first and second requesters of a vector, in ascending order, and return the prefix
  // flags of one and of two requesters at or below each position. The prefix counts take a
  // number of levels that grows with the log of N, where a scan from position 0 would take one
  // per requester.
  function automatic logic [4*N-1:0] first_two(input logic [N-1:0] requests);
    logic [N-1:0] one;
    logic [N-1:0] two;
    logic [N-1:0] one_next;
    logic [N-1:0] two_next;
    logic [N-1:0] first;
    logic [N-1:0] second;

    one = requests;
    two = '0;
    for (int unsigned span = 1; span < N; span = span * 2) begin
      one_next = one;
      two_next = two;
      for (int unsigned position = span; position < N; position++) begin
        one_next[position] = one[position] || one[position-span];
        two_next[position] = two[position] || two[position-span] ||
            (one[position] && one[position-span]);
      end
      one = one_next;
      two = two_next;
    end

    first  = requests & ~(one << 1);
    second = requests & (one << 1) & ~(two << 1);
    return {one, two, first, second};
  endfunction

  // Search the part at or after the pointer and the part below it side by side, so the second
  // grant does not wait for the first
  assign req_upper = req & at_or_after_pointer_q;
  assign req_lower = req & ~at_or_after_pointer_q;
  assign {upper_one_prefix, upper_two_prefix, upper_first, upper_second} = first_two(req_upper);
  assign {lower_one_prefix, lower_two_prefix, lower_first, lower_second} = first_two(req_lower);
  assign upper_any = upper_one_prefix[N-1];
  assign upper_two = upper_two_prefix[N-1];
  assign lower_any = lower_one_prefix[N-1];
  assign lower_two = lower_two_prefix[N-1];

  // Pick two grants in wrapped order
  always_comb begin
    if (upper_two) begin
      grant0_onehot = upper_first;
      grant1_onehot = upper_second;
    end else if (upper_any) begin
      grant0_onehot = upper_first;
      grant1_onehot = lower_first;
    end else begin
      grant0_onehot = lower_first;
      grant1_onehot = lower_second;
    end
  end

  assign grant0_valid = upper_any || lower_any;
  assign grant1_valid = upper_two || (upper_any && lower_any) || lower_two;
  assign grant0_index = IndexW'(onehot_index(SearchW'(grant0_onehot)));
  assign grant1_index = IndexW'(onehot_index(SearchW'(grant1_onehot)));

  // Move the pointer past the last grant. The positions after it are the prefix flags of the
  // last grant's search shifted up by one, taken beside the grant muxes rather than behind them.
  always_comb begin
    if (upper_two) begin
      last_prefix = upper_two_prefix;
    end else if (upper_any) begin
      last_prefix = lower_any ? lower_one_prefix : upper_one_prefix;
    end else begin
      last_prefix = lower_two ? lower_two_prefix : lower_one_prefix;
    end
  end

  // Wrap to position 0 when the last grant is the top position
  if (N > 1) begin : g_wrap
    assign at_or_after_pointer_d = last_prefix[N-2] ? N'(last_prefix << 1) : '1;
  end else begin : g_single
    assign at_or_after_pointer_d = '1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_or_after_pointer_q <= '1;
    end else if (accept && grant0_valid) begin
      at_or_after_pointer_q <= at_or_after_pointer_d;
    end
  end

endmodule
