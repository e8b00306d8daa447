// FIFO checker

module bw_fifo_sva #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [CountW-1:0] count
);

  localparam int unsigned SlotW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic push;
  logic pop;
  logic [WIDTH-1:0] shadow_q[DEPTH];
  logic [SlotW-1:0] shadow_head_q;
  logic [SlotW-1:0] shadow_tail_q;
  logic [31:0] pushes_q;
  logic [31:0] pops_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Keep a shadow copy of the contents, in push order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head_q <= '0;
      shadow_tail_q <= '0;
      pushes_q <= '0;
      pops_q <= '0;
    end else begin
      if (push) begin
        shadow_q[shadow_tail_q] <= in_data;
        shadow_tail_q <= (shadow_tail_q == SlotW'(DEPTH - 1)) ? '0 : shadow_tail_q + 1'b1;
        pushes_q <= pushes_q + 1;
      end
      if (pop) begin
        shadow_head_q <= (shadow_head_q == SlotW'(DEPTH - 1)) ? '0 : shadow_head_q + 1'b1;
        pops_q <= pops_q + 1;
      end
    end
  end

  // Occupancy
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_count_total :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == pushes_q - pops_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == CountW'(DEPTH) |-> !in_ready)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_ready_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) count < CountW'(DEPTH) |-> in_ready)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_valid_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count != '0 |-> out_valid)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Data order
  a_head_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid |-> out_data == shadow_q[shadow_head_q])
  else bw_sva_pkg::fail($sformatf("%m"));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_fifo bw_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bw_fifo_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
