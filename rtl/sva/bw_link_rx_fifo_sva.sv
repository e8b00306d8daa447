// Receiver buffer checker

module bw_link_rx_fifo_sva
  import bw_pkg::*;
#(
    localparam int unsigned IndexW = $clog2(RxFifoDepth),
    localparam int unsigned CountW = $clog2(RxFifoDepth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic write_valid,
    input rx_item_t write_item,
    input logic commit,
    input logic rollback,
    input logic visible_full,
    input logic full,
    input logic [CountW-1:0] level,
    input logic out_valid,
    input logic out_ready,
    input rx_item_t out_item
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic pop;
  rx_item_t shadow_q[RxFifoDepth];
  logic [IndexW-1:0] head_q;
  int unsigned visible_q;
  int unsigned pending_q;
  int unsigned pending_base;
  int unsigned pending_after;
  int unsigned total;
  int unsigned write_position;

  assign pop = out_valid && out_ready;
  assign total = visible_q + pending_q;

  // A rollback drops the open frame before the write of the same cycle
  assign pending_base = rollback ? 0 : pending_q;
  assign pending_after = pending_base + 32'(write_valid);
  assign write_position = (32'(head_q) + visible_q + pending_base) % RxFifoDepth;

  // Keep a shadow copy of the entries, committed and open, in write order
  always_ff @(posedge clk) begin
    if (write_valid) begin
      shadow_q[write_position] <= write_item;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      visible_q <= 0;
      pending_q <= 0;
    end else begin
      if (pop) begin
        head_q <= (head_q == IndexW'(RxFifoDepth - 1)) ? '0 : head_q + 1'b1;
      end
      if (commit) begin
        visible_q <= visible_q + pending_after - 32'(pop);
        pending_q <= 0;
      end else begin
        visible_q <= visible_q - 32'(pop);
        pending_q <= pending_after;
      end
    end
  end

  // Occupancy
  a_total_bound :
  assert property (total <= RxFifoDepth)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_level_bound :
  assert property (32'(level) <= RxFifoDepth)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_level :
  assert property (32'(level) == $past(total))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_full :
  assert property (full == (total == RxFifoDepth))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_visible_full :
  assert property (visible_full == (visible_q == RxFifoDepth))
  else bw_sva_pkg::fail($sformatf("%m"));

  // No write into a full buffer, counting the room a rollback leaves
  a_write_room :
  assert property (write_valid && !rollback |-> total < RxFifoDepth)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_write_room_after_rollback :
  assert property (write_valid && rollback |-> visible_q < RxFifoDepth)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Handshake
  a_valid_committed :
  assert property (out_valid == (visible_q != 0))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_valid_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_item))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_item_known :
  assert property (out_valid |-> !$isunknown(out_item))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Entries leave in the order they were written
  a_head_order :
  assert property (out_valid |-> out_item == shadow_q[head_q])
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_link_rx_fifo bw_link_rx_fifo_sva u_link_rx_fifo_sva (
    .clk(clk),
    .rst_n(rst_n),
    .write_valid(write_valid),
    .write_item(write_item),
    .commit(commit),
    .rollback(rollback),
    .visible_full(visible_full),
    .full(full),
    .level(level),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_item(out_item)
);
