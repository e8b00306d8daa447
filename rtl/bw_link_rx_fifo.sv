// Receiver buffer with frame commit

module bw_link_rx_fifo
  import bw_pkg::*;
#(
    localparam int unsigned IndexW = $clog2(RxFifoDepth),
    localparam int unsigned CountW = $clog2(RxFifoDepth + 1)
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

    // Entries held, committed or not, at the start of the previous cycle
    output logic [CountW-1:0] level,

    // Router side
    output logic out_valid,
    input logic out_ready,
    output rx_item_t out_item
);

  logic [IndexW-1:0] read_index_q;
  logic [IndexW-1:0] read_next_q;
  logic [IndexW-1:0] fetch_index_q;
  logic [IndexW-1:0] commit_index_q;
  logic [IndexW-1:0] write_index_q;
  logic [CountW-1:0] visible_count_q;
  logic [CountW-1:0] pending_count_q;
  logic full_q;
  logic [CountW-1:0] level_q;

  logic pop;
  logic [IndexW-1:0] write_base;
  logic [IndexW-1:0] write_next;
  logic [IndexW-1:0] write_plus;
  logic [IndexW-1:0] commit_plus;
  logic [CountW-1:0] pending_plus;
  logic [CountW-1:0] pending_next;
  logic store_valid_q;
  logic [IndexW-1:0] store_index_q;
  rx_item_t store_item_q;
  logic store_at_read;
  logic store_at_next;
  logic store_at_fetch;
  logic store_to_window;
  logic fetch_read;
  rx_item_t fetch_item;
  logic land_q;
  logic land_slot_q;
  rx_item_t window_q[2];
  logic [CountW-1:0] visible_less;
  logic [CountW-1:0] visible_more;
  logic [CountW-1:0] visible_pending;
  logic [CountW-1:0] visible_pending_less;
  logic [CountW-1:0] visible_pending_more;
  logic visible_grows;
  logic [CountW-1:0] visible_next;
  logic visible_valid_q;
  logic visible_valid_next;
  logic pending_zero;
  logic visible_one;
  logic total_one;
  logic visible_at_limit;
  logic visible_below_limit;
  logic total_at_limit;
  logic total_below_limit;
  logic full_next;

  function automatic logic [IndexW-1:0] next_index(input logic [IndexW-1:0] index);
    return (index == IndexW'(RxFifoDepth - 1)) ? '0 : index + 1'b1;
  endfunction

  assign pop = out_valid && out_ready;

  // Apply a rollback before the write of the same cycle. Both next indexes come from the
  // registers, so the late write and rollback only select.
  assign write_plus = next_index(write_index_q);
  assign commit_plus = next_index(commit_index_q);
  assign write_base = rollback ? commit_index_q : write_index_q;

  always_comb begin
    unique case ({rollback, write_valid})
      2'b11: write_next = commit_plus;
      2'b10: write_next = commit_index_q;
      2'b01: write_next = write_plus;
      default: write_next = write_index_q;
    endcase
  end

  assign pending_plus = pending_count_q + 1'b1;

  always_comb begin
    unique case ({commit, rollback, write_valid})
      3'b011: pending_next = CountW'(1);
      3'b010: pending_next = '0;
      3'b001: pending_next = pending_plus;
      3'b000: pending_next = pending_count_q;
      default: pending_next = '0;
    endcase
  end

  // Register each write and store it in the next cycle, so the late frame decision reaches
  // neither the RAM nor the window registers. The index loads every cycle, because it is read
  // only beside a registered write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_valid_q <= 1'b0;
      store_index_q <= '0;
    end else begin
      store_valid_q <= write_valid;
      store_index_q <= write_base;
    end
  end

  // Load the item every cycle, so the late write decision drives no enables here. Only a
  // registered write reads it.
  always_ff @(posedge clk) begin
    store_item_q <= write_item;
  end

  // Move the pointers. The two entries after the head are counted in registers of their own,
  // so the window compares and the RAM address start from flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q  <= '0;
      read_next_q   <= IndexW'(1);
      fetch_index_q <= IndexW'(2);
    end else if (pop) begin
      read_index_q  <= read_next_q;
      read_next_q   <= fetch_index_q;
      fetch_index_q <= next_index(fetch_index_q);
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

  // Count visible and uncommitted entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_count_q <= '0;
    end else if (write_valid || commit || rollback) begin
      pending_count_q <= pending_next;
    end
  end

  // Form every visible count a cycle can give from the registers alone, so the late commit,
  // rollback, write and pop only select one
  assign visible_less = visible_count_q - 1'b1;
  assign visible_more = visible_count_q + 1'b1;
  assign visible_pending = visible_count_q + pending_count_q;
  assign visible_pending_less = visible_pending - 1'b1;
  assign visible_pending_more = visible_pending + 1'b1;
  assign visible_grows = commit && write_valid;

  always_comb begin
    if (commit && !rollback) begin
      unique case ({visible_grows, pop})
        2'b10: visible_next = visible_pending_more;
        2'b01: visible_next = visible_pending_less;
        default: visible_next = visible_pending;
      endcase
    end else begin
      unique case ({visible_grows, pop})
        2'b10: visible_next = visible_more;
        2'b01: visible_next = visible_less;
        default: visible_next = visible_count_q;
      endcase
    end
  end

  // Register the non-empty flag beside the visible count, so the router port leaves a flop. A
  // count that grows is never empty, and the others are tested against zero and one with
  // equality terms of the registers, which keep the flag apart from the count adders.
  assign pending_zero = pending_count_q == '0;
  assign visible_one = visible_count_q == CountW'(1);
  assign total_one = (visible_one && pending_zero) ||
      (!visible_valid_q && pending_count_q == CountW'(1));

  always_comb begin
    if (commit && !rollback) begin
      unique case ({visible_grows, pop})
        2'b10: visible_valid_next = 1'b1;
        2'b01: visible_valid_next = !total_one;
        default: visible_valid_next = visible_valid_q || !pending_zero;
      endcase
    end else begin
      unique case ({visible_grows, pop})
        2'b10: visible_valid_next = 1'b1;
        2'b01: visible_valid_next = !visible_one;
        default: visible_valid_next = visible_valid_q;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visible_count_q <= '0;
      visible_valid_q <= 1'b0;
    end else if (pop || commit) begin
      visible_count_q <= visible_next;
      visible_valid_q <= visible_valid_next;
    end
  end

  // Register the full flag. The visible and uncommitted total only steps by one, or falls to the
  // visible count at a rollback, so it reaches the limit next cycle only from the limit or one
  // below. The late decision then only selects between flags formed from the registers.
  assign visible_at_limit = visible_count_q == CountW'(RxFifoDepth);
  assign visible_below_limit = visible_count_q == CountW'(RxFifoDepth - 1);
  assign total_at_limit = visible_pending == CountW'(RxFifoDepth);
  assign total_below_limit = visible_pending == CountW'(RxFifoDepth - 1);

  always_comb begin
    if (rollback) begin
      full_next = (visible_at_limit && write_valid == pop) ||
          (visible_below_limit && write_valid && !pop);
    end else begin
      full_next = (total_at_limit && write_valid == pop) ||
          (total_below_limit && write_valid && !pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= 1'b0;
    end else begin
      full_q <= full_next;
    end
  end

  // Register the fill level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else begin
      level_q <= visible_pending;
    end
  end

  assign level = level_q;
  assign visible_full = visible_at_limit;
  assign full = full_q;
  assign out_valid = visible_valid_q;

  // Store entries
  bw_ram_2p #(
      .DEPTH(RxFifoDepth),
      .WIDTH($bits(rx_item_t))
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_en  (store_valid_q),
      .write_addr(store_index_q),
      .write_data(store_item_q),
      .read_en   (fetch_read),
      .read_addr (fetch_index_q),
      .read_data (fetch_item)
  );

  // Keep the head and the entry after it in a window of two registers, one for even and one for
  // odd indexes. A store into either of them also loads its register, and an entry that joins
  // the window at a pop is read from the RAM. A store to that same entry in the cycle of the pop
  // stands in for the read, because the RAM leaves such a read undefined.
  assign store_at_read = store_index_q == read_index_q;
  assign store_at_next = store_index_q == read_next_q;
  assign store_at_fetch = store_index_q == fetch_index_q;
  assign store_to_window = store_valid_q && (store_at_read || store_at_next ||
                                             (store_at_fetch && pop));
  assign fetch_read = pop && !(store_valid_q && store_at_fetch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_q <= 1'b0;
      land_slot_q <= 1'b0;
    end else begin
      land_q <= fetch_read;
      land_slot_q <= fetch_index_q[0];
    end
  end

  // Land a read in the register its index selects. A store in the same cycle can only be to the
  // same entry, and is newer.
  for (genvar slot = 0; slot < 2; slot++) begin : g_window
    always_ff @(posedge clk) begin
      if (store_to_window && store_index_q[0] == 1'(slot)) begin
        window_q[slot] <= store_item_q;
      end else if (land_q && land_slot_q == 1'(slot)) begin
        window_q[slot] <= fetch_item;
      end
    end
  end

  // Take a head that is still in the store register from there
  assign out_item = (store_valid_q && store_at_read) ? store_item_q : window_q[read_index_q[0]];

  // The window registers alternate between even and odd indexes across the wrap
  if (RxFifoDepth % 2 != 0) begin : g_odd_depth
    $error("bw_link_rx_fifo: RxFifoDepth %0d is odd", RxFifoDepth);
  end

endmodule
