// Page assembly write queue

module bw_page_assembly_wrq
  import bw_pkg::*;
#(
    parameter  int unsigned DEPTH  = 8,
    parameter  int unsigned PUSHES = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Pushes, in order of index, any subset per cycle
    input logic [PUSHES-1:0] push_valid,
    input wr_req_t [PUSHES-1:0] push_data,

    // Queue head
    output logic out_valid,
    input logic out_ready,
    output wr_req_t out_data,

    output logic [CountW-1:0] count
);

  localparam int unsigned PtrW = $clog2(DEPTH);

  wr_req_t [DEPTH-1:0] entry_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_next;
  logic [PUSHES-1:0][PtrW-1:0] push_slot;
  logic [CountW-1:0] push_count;
  logic pop;

  // Place pushes in order
  always_comb begin
    push_count = '0;
    for (int index = 0; index < PUSHES; index++) begin
      push_slot[index] = wr_ptr_q + PtrW'(push_count);
      push_count = push_count + CountW'(push_valid[index]);
    end
  end

  assign out_valid = count_q != '0;
  assign pop = out_valid && out_ready;
  assign out_data = entry_q[rd_ptr_q];
  assign count = count_q;
  assign count_next = count_q + push_count - CountW'(pop);

  always_ff @(posedge clk) begin
    for (int index = 0; index < PUSHES; index++) begin
      if (push_valid[index]) begin
        entry_q[push_slot[index]] <= push_data[index];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PtrW'(push_count);
      rd_ptr_q <= rd_ptr_q + PtrW'(pop);
      count_q  <= count_next;
    end
  end

endmodule
