// Formatter chain list

module bw_formatter_pairs
  import bw_pkg::*;
  import bw_formatter_pkg::*;
#(
    parameter int unsigned PairBufDepth = 4
) (
    input logic clk,
    input logic rst_n,

    // Current record
    input logic fmt_pairs_start,
    input rec_t fmt_pairs_rec,

    // Chains of the record's slice made final, and the slice complete
    input logic fmt_pairs_final_valid,
    input link_t fmt_pairs_final_link,
    input logic fmt_pairs_done_valid,
    input link_mask_t fmt_pairs_done_mask,
    input logic fmt_pairs_done_truncated,

    // Slot lookup, one cycle later
    output slot_t fmt_st_view_slot,
    input slot_view_t st_fmt_view,

    // Chains in walk order
    output logic  pairs_fmt_valid,
    output pair_t pairs_fmt_pair,
    input  logic  fmt_pairs_pop,
    output logic  pairs_fmt_done
);

  localparam int unsigned PairCountW = $clog2(PairBufDepth + 1);
  localparam int unsigned CreditW = PairCountW + 1;
  localparam int unsigned PartW = TimeW / 3;

  // Record state
  logic is_event_q;
  slot_t first_slot_q;
  slot_count_t slot_count_q;
  tick_time_t window_start_q;
  slice_ticks_t window_ticks_q;
  tick_time_t window_end_q;
  logic [2:0] window_end_load_q;
  logic window_end_carry_q;

  // Slice records
  logic slice_waiting_q;
  logic slice_drop_q;
  link_mask_t slice_known_q;
  link_mask_t slice_pending_q;
  link_mask_t slice_new;
  link_mask_t slice_final_onehot;
  link_t slice_link;
  logic slice_pick_load;
  logic slice_pick_valid_q;
  link_t slice_pick_link_q;
  pair_t slice_pair;

  // Event walk order
  link_mask_t event_mask_q;
  slot_count_t event_index_q;
  link_t event_link;
  logic event_index_last;
  logic event_issue;
  logic [CreditW-1:0] credits_used;

  // Lookup stage
  logic lookup_valid_q;
  link_t lookup_link_q;
  slot_t lookup_slot_q;
  logic lookup_last_q;

  // View stage
  logic view_valid_q;
  link_t view_link_q;
  slot_t view_slot_q;
  logic view_last_q;

  // Read stage
  logic read_valid_q;
  link_t read_link_q;
  slot_t read_slot_q;
  logic read_last_q;
  logic read_skip_q;
  tick_time_t read_start_q;

  // Bound stage
  logic bound_valid_q;
  link_t bound_link_q;
  slot_t bound_slot_q;
  logic bound_last_q;
  logic bound_skip_q;
  time_difference_t bound_lo_q;
  time_difference_t bound_hi_q;
  tick_time_t bound_lo;
  tick_time_t bound_hi;
  pair_t bound_pair;

  // Event pair buffer
  logic pair_buf_in_ready;
  logic pair_buf_valid;
  pair_t pair_buf_out;
  logic [PairCountW-1:0] pair_buf_count;
  logic unused_buf_status;
  logic unused_view;
  logic [2**LinkW-1:0] view_chain_padded;
  logic unused_rec;

  // Clamp a bound to 0 to 4,096
  function automatic bound_t clamp_bound(input tick_time_t offset);
    if (offset[TimeW-1]) begin
      return '0;
    end else if (offset[TimeW-2:TickW] != '0) begin
      return BoundW'(MaxSliceTicks);
    end
    return BoundW'(offset[TickW-1:0]);
  endfunction

  // Latch the record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_event_q <= 1'b0;
      first_slot_q <= '0;
      slot_count_q <= '0;
      window_start_q <= '0;
      window_ticks_q <= '0;
    end else if (fmt_pairs_start) begin
      is_event_q <= fmt_pairs_rec.is_event;
      first_slot_q <= fmt_pairs_rec.slot;
      slot_count_q <= fmt_pairs_rec.slot_count;
      window_start_q <= fmt_pairs_rec.start;
      window_ticks_q <= fmt_pairs_rec.ticks;
    end
  end

  // Form the window end in three stages of its own, one 16-bit part each, lowest first. It is
  // complete a cycle before the bound stage first reads it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_end_load_q <= '0;
    end else begin
      window_end_load_q <= {window_end_load_q[1:0], fmt_pairs_start};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_end_q <= '0;
      window_end_carry_q <= 1'b0;
    end else if (window_end_load_q[0]) begin
      {window_end_carry_q, window_end_q[PartW-1:0]} <=
          {1'b0, window_start_q[PartW-1:0]} + (PartW + 1)'(window_ticks_q);
    end else if (window_end_load_q[1]) begin
      {window_end_carry_q, window_end_q[2*PartW-1:PartW]} <=
          {1'b0, window_start_q[2*PartW-1:PartW]} + (PartW + 1)'(window_end_carry_q);
    end else if (window_end_load_q[2]) begin
      window_end_q[TimeW-1:2*PartW] <= window_start_q[TimeW-1:2*PartW] + PartW'(window_end_carry_q);
    end
  end

  // Slice records read one chain per link, each once it is final. An early record learns its
  // chains from final events and from the done event, and drops the chains it has not started
  // once the done event says the slice was truncated.
  always_comb begin
    slice_final_onehot = '0;
    for (int link = 0; link < NumLinks; link++) begin
      slice_final_onehot[link] = fmt_pairs_final_valid && fmt_pairs_final_link == link_t'(link);
    end
  end

  assign slice_new = (slice_final_onehot |
      (fmt_pairs_done_valid ? fmt_pairs_done_mask : link_mask_t'(0))) & ~slice_known_q;

  assign slice_link = LinkW'(onehot_index(lowest_onehot(SearchW'(slice_pending_q))));
  assign slice_pick_load = (!slice_pick_valid_q || fmt_pairs_pop) && slice_pending_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_waiting_q <= 1'b0;
      slice_drop_q <= 1'b0;
      slice_known_q <= '0;
      slice_pending_q <= '0;
    end else if (fmt_pairs_start) begin
      slice_waiting_q <= fmt_pairs_rec.early && !fmt_pairs_rec.is_event;
      slice_drop_q <= fmt_pairs_rec.flags.truncated && !fmt_pairs_rec.is_event;
      slice_known_q <= fmt_pairs_rec.is_event ? link_mask_t'(0) :
          fmt_pairs_rec.chain_mask | slice_final_onehot;
      slice_pending_q <= fmt_pairs_rec.is_event ? link_mask_t'(0) :
          fmt_pairs_rec.chain_mask | slice_final_onehot;
    end else begin
      if (fmt_pairs_done_valid) begin
        slice_waiting_q <= 1'b0;
        if (fmt_pairs_done_truncated) begin
          slice_drop_q <= 1'b1;
        end
      end
      slice_known_q <= slice_known_q | slice_new;
      if (slice_pick_load) begin
        slice_pending_q <= (slice_pending_q & ~(link_mask_t'(1) << slice_link)) | slice_new;
      end else begin
        slice_pending_q <= slice_pending_q | slice_new;
      end
    end
  end

  // Hold the next chain in a register, so the read request is not formed behind the pick. A
  // chain whose read starts once the slice is known to be truncated is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_pick_valid_q <= 1'b0;
      slice_pick_link_q  <= '0;
    end else if (fmt_pairs_start) begin
      slice_pick_valid_q <= 1'b0;
    end else if (!slice_pick_valid_q || fmt_pairs_pop) begin
      slice_pick_valid_q <= slice_pick_load;
      if (slice_pick_load) begin
        slice_pick_link_q <= slice_link;
      end
    end
  end

  always_comb begin
    slice_pair = '0;
    slice_pair.link = slice_pick_link_q;
    slice_pair.slot = first_slot_q;
    slice_pair.has_chain = 1'b1;
    slice_pair.link_last = 1'b1;
    slice_pair.drop = slice_drop_q || (fmt_pairs_done_valid && fmt_pairs_done_truncated);
    slice_pair.window = WholeSlice;
  end

  // Walk event chains in link order
  assign event_link = LinkW'(onehot_index(lowest_onehot(SearchW'(event_mask_q))));
  assign event_index_last = event_index_q + 1'b1 >= slot_count_q;
  assign credits_used = CreditW'(lookup_valid_q) + CreditW'(view_valid_q) +
      CreditW'(read_valid_q) + CreditW'(bound_valid_q) + CreditW'(pair_buf_count);
  assign event_issue = event_mask_q != '0 && !window_end_load_q[0] &&
      credits_used < CreditW'(PairBufDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_mask_q  <= '0;
      event_index_q <= '0;
    end else if (fmt_pairs_start) begin
      event_mask_q  <= fmt_pairs_rec.is_event ? fmt_pairs_rec.chain_mask : link_mask_t'(0);
      event_index_q <= '0;
    end else if (event_issue) begin
      if (event_index_last) begin
        event_mask_q[event_link] <= 1'b0;
        event_index_q <= '0;
      end else begin
        event_index_q <= event_index_q + 1'b1;
      end
    end
  end

  // Look the slot up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
      view_valid_q   <= 1'b0;
      read_valid_q   <= 1'b0;
      bound_valid_q  <= 1'b0;
    end else begin
      lookup_valid_q <= event_issue;
      view_valid_q   <= lookup_valid_q;
      read_valid_q   <= view_valid_q;
      bound_valid_q  <= read_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_link_q <= '0;
      lookup_slot_q <= '0;
      lookup_last_q <= 1'b0;
    end else if (event_issue) begin
      lookup_link_q <= event_link;
      lookup_slot_q <= first_slot_q + SlotW'(event_index_q);
      lookup_last_q <= event_index_last;
    end
  end

  assign fmt_st_view_slot = lookup_slot_q;

  always_ff @(posedge clk) begin
    if (lookup_valid_q) begin
      view_link_q <= lookup_link_q;
      view_slot_q <= lookup_slot_q;
      view_last_q <= lookup_last_q;
    end
  end

  // Take the view into local flops first, because it comes from the slice table across the
  // block and the subtracts below fill the next cycle
  assign view_chain_padded = {{(2 ** LinkW - NumLinks) {1'b0}}, st_fmt_view.chain_mask};

  always_ff @(posedge clk) begin
    if (view_valid_q) begin
      read_link_q  <= view_link_q;
      read_slot_q  <= view_slot_q;
      read_last_q  <= view_last_q;
      read_skip_q  <= st_fmt_view.mode != MODE_TRIGGERED || !view_chain_padded[view_link_q];
      read_start_q <= st_fmt_view.start;
    end
  end

  // Rebase the window bounds
  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      bound_link_q <= read_link_q;
      bound_slot_q <= read_slot_q;
      bound_last_q <= read_last_q;
      bound_skip_q <= read_skip_q;
      bound_lo_q   <= split_time_difference(window_start_q, read_start_q);
      bound_hi_q   <= split_time_difference(window_end_q, read_start_q);
    end
  end

  assign unused_view = ^st_fmt_view.ticks;
  assign unused_rec = ^{
    fmt_pairs_rec.slice_id,
    fmt_pairs_rec.epoch,
    fmt_pairs_rec.trigger_before,
    fmt_pairs_rec.mode,
    fmt_pairs_rec.uplinks,
    fmt_pairs_rec.link_mask,
    fmt_pairs_rec.dead_mask,
    fmt_pairs_rec.flags.ecc_uncorrectable,
    fmt_pairs_rec.flags.ecc_corrected,
    fmt_pairs_rec.flags.trigger_overflow,
    fmt_pairs_rec.flags.clipped,
    fmt_pairs_rec.flags.run_stop,
    fmt_pairs_rec.flags.forced,
    fmt_pairs_rec.flags.closed_by_depth
  };

  // Clamp and queue
  assign bound_lo = join_time_difference(bound_lo_q);
  assign bound_hi = join_time_difference(bound_hi_q);

  always_comb begin
    bound_pair = '0;
    bound_pair.link = bound_link_q;
    bound_pair.slot = bound_slot_q;
    bound_pair.has_chain = !bound_skip_q;
    bound_pair.link_last = bound_last_q;
    bound_pair.window.lo = clamp_bound(bound_lo);
    bound_pair.window.hi = clamp_bound(bound_hi);
    bound_pair.window.rebase = bound_lo_q.low[TickW-1:0];
  end

  bw_fifo #(
      .WIDTH($bits(pair_t)),
      .DEPTH(PairBufDepth)
  ) u_pair_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(bound_valid_q),
      .in_ready(pair_buf_in_ready),
      .in_data(bound_pair),
      .out_valid(pair_buf_valid),
      .out_ready(fmt_pairs_pop && is_event_q),
      .out_data(pair_buf_out),
      .count(pair_buf_count)
  );

  // The credit count keeps the buffer from overflowing
  assign unused_buf_status = pair_buf_in_ready;

  // Offer the next chain
  assign pairs_fmt_valid = is_event_q ? pair_buf_valid : slice_pick_valid_q;
  assign pairs_fmt_pair = is_event_q ? pair_buf_out : slice_pair;
  assign pairs_fmt_done = !slice_waiting_q && slice_pending_q == '0 && !slice_pick_valid_q &&
      event_mask_q == '0 && !lookup_valid_q && !view_valid_q && !read_valid_q &&
      !bound_valid_q && !pair_buf_valid;

endmodule
