// Receiver FIFO with frame commit

module bw_link_rx_fifo
  import bw_pkg::*;
#(
    localparam int unsigned IndexW = $clog2(RxFifoDepth)
) (
    input logic clk,
    input logic rst_n,

    // Frame side
    input logic write_valid,
    input rx_item_t write_item,
    input logic commit,
    input logic rollback,
    output logic visible_full,
    output logic full,

    // Router side
    output logic out_valid,
    input logic out_ready,
    output rx_item_t out_item
);

  rx_item_t entry_q[RxFifoDepth];

  logic [IndexW-1:0] read_index_q;
  logic [IndexW-1:0] commit_index_q;
  logic [IndexW-1:0] write_index_q;
  logic [RxFifoDepth-1:0] visible_level_q;
  logic [RxFifoDepth-1:0] total_level_q;

  logic pop;
  logic [IndexW-1:0] write_base;
  logic [IndexW-1:0] write_next;
  logic store_valid_q;
  logic [IndexW-1:0] store_index_q;
  rx_item_t store_item_q;
  rx_item_t entry_item;
  logic [RxFifoDepth-1:0] visible_next;
  logic [RxFifoDepth-1:0] total_next;

  function automatic logic [IndexW-1:0] next_index(input logic [IndexW-1:0] index);
    return (index == IndexW'(RxFifoDepth - 1)) ? '0 : index + 1'b1;
  endfunction

  assign pop = out_valid && out_ready;

  // Apply a rollback before the write of the same cycle
  assign write_base = rollback ? commit_index_q : write_index_q;
  assign write_next = write_valid ? next_index(write_base) : write_base;

  // Register each write and store it in the next cycle. The frame decision arrives late, and
  // the enables of all 40 entries would otherwise hang on it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_valid_q <= 1'b0;
      store_index_q <= '0;
    end else begin
      store_valid_q <= write_valid;
      if (write_valid) begin
        store_index_q <= write_base;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      store_item_q <= write_item;
    end
  end

  // Store entries
  always_ff @(posedge clk) begin
    for (int i = 0; i < RxFifoDepth; i++) begin
      if (store_valid_q && store_index_q == IndexW'(i)) begin
        entry_q[i] <= store_item_q;
      end
    end
  end

  // Move the pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q <= '0;
    end else if (pop) begin
      read_index_q <= next_index(read_index_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
    end else if (write_valid || rollback) begin
      write_index_q <= write_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_index_q <= '0;
    end else if (commit) begin
      commit_index_q <= write_next;
    end
  end

  // Count the visible entries and the visible plus uncommitted ones as level codes, in which bit
  // i is set while more than i entries are counted. A step of one is then a shift, so the late
  // frame decision only selects between neighbouring bits and never feeds an adder.
  function automatic logic [RxFifoDepth-1:0] step_level(input logic [RxFifoDepth-1:0] level,
                                                        input logic up, input logic down);
    if (up && !down) begin
      return {level[RxFifoDepth-2:0], 1'b1};
    end else if (down && !up) begin
      return {1'b0, level[RxFifoDepth-1:1]};
    end
    return level;
  endfunction

  // A commit makes every uncommitted entry visible, and a rollback drops them
  always_comb begin
    if (commit && !rollback) begin
      visible_next = step_level(total_level_q, write_valid, pop);
    end else begin
      visible_next = step_level(visible_level_q, commit && write_valid, pop);
    end
    if (rollback) begin
      total_next = step_level(visible_level_q, write_valid, pop);
    end else begin
      total_next = step_level(total_level_q, write_valid, pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visible_level_q <= '0;
      total_level_q <= '0;
    end else begin
      visible_level_q <= visible_next;
      total_level_q <= total_next;
    end
  end

  assign visible_full = visible_level_q[RxFifoDepth-1];
  assign full = total_level_q[RxFifoDepth-1];
  assign out_valid = visible_level_q[0];

  // Select the head entry. The loop keeps the read inside the 40 entries, and a head that is
  // still on its way to the entries is taken from the store register.
  always_comb begin
    entry_item = entry_q[0];
    for (int i = 1; i < RxFifoDepth; i++) begin
      if (read_index_q == IndexW'(i)) begin
        entry_item = entry_q[i];
      end
    end
  end

  assign out_item = (store_valid_q && store_index_q == read_index_q) ? store_item_q : entry_item;

endmodule
