// Formatter chain walker

module bw_formatter_walk
  import bw_pkg::*;
  import bw_formatter_pkg::*;
#(
    parameter  int unsigned ChainBufDepth = 4,
    localparam int unsigned ChainCountW   = $clog2(ChainBufDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Current record
    input logic fmt_walk_is_event,
    input logic fmt_walk_pairs_done,

    // Chains in walk order, queued as their descriptor reads are issued
    input logic  fmt_walk_pair_push,
    input pair_t fmt_walk_pair,

    // Page reads
    output logic  walk_fmt_page_valid,
    output link_t walk_fmt_page_link,
    output page_t walk_fmt_page,
    output logic  walk_fmt_page_oldest,
    input  logic  fmt_walk_page_issue,

    // Responses, in request order
    input logic fmt_walk_rsp_page,
    input logic fmt_walk_rsp_chain,
    input rd_rsp_t fmt_walk_rsp,
    output link_t walk_fmt_rsp_link,

    // Chain taken this cycle
    output logic walk_fmt_chain_pop,
    output link_t walk_fmt_chain_link,
    output logic [ChainHitsW-1:0] walk_fmt_chain_hits,
    output logic walk_fmt_chain_bad,
    output logic walk_fmt_chain_corrected,
    output logic walk_fmt_chain_last,
    output logic walk_fmt_chain_drop,

    // Pages in walk order
    output logic walk_filter_page_valid,
    output page_data_t walk_filter_page_data,
    output page_info_t walk_filter_page_info,
    output logic [HitsPerPage-1:0] walk_filter_page_keep,
    input logic filter_walk_page_pop,

    // Block jobs
    output logic walk_emit_block_valid,
    output block_job_t walk_emit_block,
    input logic emit_walk_block_pop,
    output logic walk_emit_chains_taken
);

  localparam int unsigned StoreDepth = 8;
  localparam int unsigned StoreW = $clog2(StoreDepth);
  localparam int unsigned StoreCountW = $clog2(StoreDepth + 1);
  localparam int unsigned HeadReserve = 2;
  localparam int unsigned NextLead = 2;
  localparam int unsigned LaterRoom = StoreDepth - HeadReserve;
  localparam int unsigned TagDepth = WalkChases;
  localparam int unsigned TagCountW = $clog2(TagDepth + 1);
  localparam int unsigned BlockBufDepth = 16;
  localparam int unsigned BlockCountW = $clog2(BlockBufDepth + 1);

  typedef logic [StoreW-1:0] store_ptr_t;
  typedef logic [StoreCountW-1:0] store_count_t;

  // Chain descriptor and ECC verdict
  typedef struct packed {
    logic desc_bad;
    logic desc_corrected;
    logic has_pages;
    chain_desc_t chain;
  } chain_entry_t;

  // One chain being walked
  typedef struct packed {
    page_t page;
    page_count_t pages_left;
    logic [ChainHitsW-1:0] hits_left;
    link_t link;
    window_t window;
  } chase_state_t;

  // Chains waiting for the walker
  logic pair_buf_valid;
  logic pair_buf_in_ready;
  pair_t pair_buf_out;
  logic [ChainCountW-1:0] pair_buf_count;

  // Chain descriptor buffer
  chain_entry_t chain_buf_in;
  chain_entry_t chain_buf_out;
  logic chain_buf_valid;
  logic chain_buf_in_ready;
  logic [ChainCountW-1:0] chain_buf_count;

  // Chain take
  logic take_chain;
  logic take_bad;
  logic take_walks;
  logic [ChainHitsW-1:0] take_hits;
  page_count_t take_pages;

  // Chase ring
  chase_state_t chase_q[WalkChases];
  logic [WalkChases-1:0] chase_busy_q;
  logic [WalkChases-1:0] chase_ready_q;
  logic [WalkChases-1:0] chase_bad_q;
  logic [WalkChases-1:0] chase_reading_q;
  chase_t chase_head_q;
  chase_t chase_tail_q;
  logic [WalkChases-1:0] tail_onehot_q;
  logic tail_busy;
  chase_t chase_next;
  chase_t chase_next_q;
  logic [WalkChases-1:0] head_onehot_q;
  logic [WalkChases-1:0] head_above_q;
  logic [WalkChases-1:0] next_onehot_q;
  logic [WalkChases-1:0] chase_parked;
  store_count_t next_held;
  store_count_t next_missing;
  store_count_t next_missing_q;
  logic next_missing_stale_q;
  store_count_t next_missing_used;
  logic [WalkChases-1:0] chase_eligible;
  logic chase_alloc;
  logic chase_retire;

  // Read fields of every chase
  page_hits_t chase_page_hits[WalkChases];
  logic [WalkChases-1:0] chase_expects_next;

  // Read issue
  logic [WalkChases-1:0] eligible_above;
  logic [WalkChases-1:0] pick_lowest;
  logic pick_any;
  chase_t pick_chase;
  logic [WalkChases-1:0] pick_onehot;
  logic chase_bypass;
  logic issue_any;
  logic [WalkChases-1:0] issue_step_q;
  chase_t issue_chase;
  logic [WalkChases-1:0] issue_onehot;
  chase_state_t issue_state;
  page_tag_t issue_tag;

  // Read tags
  logic tag_push_q;
  page_tag_t tag_push_data_q;
  page_tag_t rsp_tag;
  logic tag_valid;
  logic tag_in_ready;
  logic [TagCountW-1:0] tag_count;

  // Response stage
  logic rsp_past_window;
  logic rsp_data_bad;
  page_info_t rsp_info;
  store_ptr_t rsp_slot;
  logic [HitsPerPage-1:0] rsp_keep_mask;

  // Skip stage
  logic skip_valid_q;
  chase_t skip_chase_q;
  logic [WalkChases-1:0] skip_onehot_q;
  store_ptr_t skip_slot_q;
  // Read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic skip_keep_any_q;
  logic skip_chain_last_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic skip_drop_q;
  logic skip_data_bad_q;
  logic skip_page;
  logic skip_append;

  // Page store
  page_data_t store_data_q[StoreDepth];
  page_info_t store_info_q[StoreDepth];
  logic [HitsPerPage-1:0] store_keep_q[StoreDepth];
  store_ptr_t store_next_q[StoreDepth];
  logic [StoreDepth-1:0] store_carry_bad_q;
  logic [StoreDepth-1:0] store_free_q;
  store_count_t store_reserved_q;
  store_count_t store_reserved_kept;
  store_ptr_t list_head_q[WalkChases];
  store_ptr_t list_tail_q[WalkChases];
  store_count_t list_count_q[WalkChases];
  logic head_room;
  logic other_room;
  logic later_room;

  // Output stage
  logic drain;
  logic out_load;
  store_ptr_t drain_slot;
  page_info_t drain_info;
  logic out_valid_q;
  page_data_t out_data_q;
  page_info_t out_info_q;
  logic [HitsPerPage-1:0] out_keep_q;

  // Block jobs
  block_job_t block_buf_in;
  logic block_buf_push;
  logic block_buf_pop;
  logic block_buf_in_ready;
  logic block_buf_out_valid;
  logic [BlockCountW-1:0] block_buf_count;
  logic block_valid_q;
  logic block_room_q;
  logic unused_buf_status;

  // Lowest set bit
  function automatic logic [WalkChases-1:0] lowest_onehot(input logic [WalkChases-1:0] mask);
    logic [WalkChases-1:0] onehot;
    onehot = '0;
    for (int chase = WalkChases - 1; chase >= 0; chase--) begin
      if (mask[chase]) begin
        onehot = WalkChases'(1) << chase;
      end
    end
    return onehot;
  endfunction

  // Lowest free slot
  function automatic store_ptr_t lowest_free(input logic [StoreDepth-1:0] mask);
    store_ptr_t index;
    index = '0;
    for (int slot = StoreDepth - 1; slot >= 0; slot--) begin
      if (mask[slot]) begin
        index = store_ptr_t'(slot);
      end
    end
    return index;
  endfunction

  // The tag, pair and chain reservations of the lane guarantee room in these buffers
  assign unused_buf_status = ^{
    tag_valid,
    tag_in_ready,
    tag_count,
    pair_buf_in_ready,
    pair_buf_count,
    pair_buf_out.slot,
    chain_buf_in_ready,
    chain_buf_count,
    block_buf_in_ready,
    block_buf_out_valid,
    block_buf_count,
    fmt_walk_rsp.kind,
    fmt_walk_rsp.chain.tail,
    fmt_walk_rsp.chain.pages,
    fmt_walk_rsp.desc.hit_count,
    fmt_walk_rsp.desc.spare,
    fmt_walk_rsp.data_corrected
  };

  // Chains in return order
  bw_fifo #(
      .WIDTH($bits(pair_t)),
      .DEPTH(ChainBufDepth),
      .HEAD_REG(1'b1)
  ) u_pair_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fmt_walk_pair_push),
      .in_ready(pair_buf_in_ready),
      .in_data(fmt_walk_pair),
      .out_valid(pair_buf_valid),
      .out_ready(take_chain),
      .out_data(pair_buf_out),
      .count(pair_buf_count)
  );

  assign chain_buf_in.desc_bad = fmt_walk_rsp.desc_uncorrectable;
  assign chain_buf_in.desc_corrected = fmt_walk_rsp.desc_corrected;
  assign chain_buf_in.has_pages = !fmt_walk_rsp.desc_uncorrectable && fmt_walk_rsp.chain.hits != '0;
  assign chain_buf_in.chain = fmt_walk_rsp.chain;

  bw_fifo #(
      .WIDTH($bits(chain_entry_t)),
      .DEPTH(ChainBufDepth),
      .HEAD_REG(1'b1)
  ) u_chain_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fmt_walk_rsp_chain),
      .in_ready(chain_buf_in_ready),
      .in_data(chain_buf_in),
      .out_valid(chain_buf_valid),
      .out_ready(take_chain && pair_buf_out.has_chain),
      .out_data(chain_buf_out),
      .count(chain_buf_count)
  );

  // Take the next chain with its descriptor, and give it a chase when it has pages to read
  assign take_bad = pair_buf_out.has_chain && chain_buf_out.desc_bad;
  assign take_hits = (!pair_buf_out.has_chain || take_bad) ? '0 : chain_buf_out.chain.hits;
  // Judge the chain's pages from a flag made as its descriptor arrives, and the tail chase from a
  // one-hot copy. Both keep the hit count and a decode off the path into the chase state.
  assign take_walks = pair_buf_out.has_chain && !pair_buf_out.drop && chain_buf_out.has_pages;
  assign tail_busy = |(chase_busy_q & tail_onehot_q);
  assign take_chain = pair_buf_valid && (!pair_buf_out.has_chain || chain_buf_valid) &&
      (pair_buf_out.drop || block_room_q) && (!take_walks || !tail_busy);
  assign chase_alloc = take_chain && take_walks;

  // Pages follow from the hit count, every page but the last being full
  assign take_pages = page_count_t'((17'(take_hits) + 17'd15) >> 4);

  assign walk_fmt_chain_pop = take_chain;
  assign walk_fmt_chain_link = pair_buf_out.link;
  assign walk_fmt_chain_hits = take_hits;
  assign walk_fmt_chain_bad = take_bad;
  assign walk_fmt_chain_corrected = pair_buf_out.has_chain && chain_buf_out.desc_corrected;
  assign walk_fmt_chain_last = pair_buf_out.link_last;
  assign walk_fmt_chain_drop = pair_buf_out.drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chase_tail_q  <= '0;
      tail_onehot_q <= WalkChases'(1);
    end else if (chase_alloc) begin
      chase_tail_q  <= chase_tail_q + 1'b1;
      tail_onehot_q <= {tail_onehot_q[WalkChases-2:0], tail_onehot_q[WalkChases-1]};
    end
  end

  // Keep room for the oldest chain. The next chain reads on so its pages are ready when the
  // oldest one ends, and every later chain stops at its first stored page.
  assign head_room = store_reserved_q < store_count_t'(StoreDepth);
  assign other_room = store_reserved_q < store_count_t'(StoreDepth - HeadReserve);
  assign chase_next = chase_next_q;

  // Count the next chain's pages
  assign next_held = list_count_q[chase_next] +
      store_count_t'(chase_reading_q[chase_next] && !chase_ready_q[chase_next]) +
      store_count_t'(skip_valid_q && skip_chase_q == chase_next);

  // Later chains leave room for two pages of the next chain. A block's first page lasts fewer
  // beats than a page read takes to reach the beat generator, so one page is not enough.
  assign next_missing = (chase_busy_q[chase_next] && chase_reading_q[chase_next] &&
      next_held < store_count_t'(NextLead)) ? store_count_t'(NextLead) - next_held : '0;

  // Take the count from the previous cycle, off the read pick. It can only have fallen since,
  // unless a chase was allocated or retired or a page dropped, and then the full lead is kept.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_missing_q <= '0;
      next_missing_stale_q <= 1'b1;
    end else begin
      next_missing_q <= next_missing;
      next_missing_stale_q <= chase_alloc || chase_retire || skip_page;
    end
  end

  assign next_missing_used = next_missing_stale_q ? store_count_t'(NextLead) : next_missing_q;

  always_comb begin
    unique case (next_missing_used)
      store_count_t'(0): later_room = store_reserved_q < store_count_t'(LaterRoom);
      store_count_t'(1): later_room = store_reserved_q < store_count_t'(LaterRoom - 1);
      default: later_room = store_reserved_q < store_count_t'(LaterRoom - NextLead);
    endcase
  end

  always_comb begin
    for (int chase = 0; chase < WalkChases; chase++) begin
      chase_parked[chase] = !next_onehot_q[chase] && (list_count_q[chase] != '0 ||
          (skip_onehot_q[chase] && !skip_drop_q));
      chase_eligible[chase] = chase_busy_q[chase] && chase_ready_q[chase];
      if (head_onehot_q[chase]) begin
        chase_eligible[chase] = chase_eligible[chase] && head_room;
      end else if (next_onehot_q[chase]) begin
        chase_eligible[chase] = chase_eligible[chase] && other_room;
      end else begin
        chase_eligible[chase] = chase_eligible[chase] && !chase_parked[chase] && later_room;
      end
    end
  end

  // Read for the oldest chain that can go, the lowest eligible chase from the head up or else
  // the lowest below it. The mask of chases from the head up is kept in a register, so the pick
  // needs no add or decode of the head.
  assign eligible_above = chase_eligible & head_above_q;
  assign pick_any = chase_eligible != '0;
  assign pick_lowest = lowest_onehot(eligible_above != '0 ? eligible_above : chase_eligible);
  assign pick_onehot = pick_any ? pick_lowest : head_onehot_q;

  always_comb begin
    pick_chase = '0;
    for (int chase = 0; chase < WalkChases; chase++) begin
      if (pick_lowest[chase]) begin
        pick_chase = pick_chase | chase_t'(chase);
      end
    end
    if (!pick_any) begin
      pick_chase = chase_head_q;
    end
  end

  // Read the oldest chain's next page straight from the response, because that chain alone
  // sets the pace of a slice record. Only a window that ends with the slice (hi at 4,096) is
  // bypassed, so the first-tick compare stays off the path into the read request.
  assign chase_bypass = fmt_walk_rsp_page && rsp_tag.chase == chase_head_q &&
      rsp_tag.expects_next && rsp_tag.window.hi[BoundW-1] && fmt_walk_rsp.desc.next_valid &&
      !fmt_walk_rsp.desc_uncorrectable && head_room;
  assign issue_any = chase_bypass || pick_any;
  assign issue_chase = chase_bypass ? chase_head_q : pick_chase;
  assign issue_onehot = chase_bypass ? head_onehot_q : pick_onehot;

  always_comb begin
    for (int chase = 0; chase < WalkChases; chase++) begin
      chase_expects_next[chase] = chase_q[chase].pages_left != page_count_t'(1);
      chase_page_hits[chase] = (chase_q[chase].hits_left > ChainHitsW'(HitsPerPage)) ?
          page_hits_t'(HitsPerPage) : page_hits_t'(chase_q[chase].hits_left);
    end
  end

  // Select the issued chase
  always_comb begin
    issue_state = '0;
    issue_tag.expects_next = 1'b0;
    issue_tag.hits = '0;
    for (int chase = 0; chase < WalkChases; chase++) begin
      if (issue_onehot[chase]) begin
        issue_state = issue_state | chase_q[chase];
        issue_tag.expects_next = issue_tag.expects_next | chase_expects_next[chase];
        issue_tag.hits = issue_tag.hits | chase_page_hits[chase];
      end
    end
  end

  assign issue_tag.chase = issue_chase;
  assign issue_tag.link = issue_state.link;
  assign issue_tag.window = issue_state.window;

  assign walk_fmt_page_valid = issue_any;
  assign walk_fmt_page_link = issue_state.link;
  assign walk_fmt_page_oldest = chase_bypass || |(chase_eligible & head_onehot_q);
  assign walk_fmt_page = chase_bypass ? fmt_walk_rsp.desc.next_page : issue_state.page;

  // Queue each tag a cycle after its read is issued, so the queue write does not follow the
  // issue decision. The tag reaches the head register two cycles after the issue, and no
  // response can come before the read latency has passed after the request is taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_push_q <= 1'b0;
    end else begin
      tag_push_q <= fmt_walk_page_issue;
    end
  end

  // Load the tag in every cycle, because it is pushed only after an issue. An enable here would
  // put the late issue in front of the whole tag.
  always_ff @(posedge clk) begin
    tag_push_data_q <= issue_tag;
  end

  bw_fifo #(
      .WIDTH($bits(page_tag_t)),
      .DEPTH(TagDepth),
      .HEAD_REG(1'b1)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tag_push_q),
      .in_ready(tag_in_ready),
      .in_data(tag_push_data_q),
      .out_valid(tag_valid),
      .out_ready(fmt_walk_rsp_page),
      .out_data(rsp_tag),
      .count(tag_count)
  );

  assign walk_fmt_rsp_link = rsp_tag.link;

  // Stop a walk past the window
  assign rsp_past_window = BoundW'(fmt_walk_rsp.desc.first_tick) >= rsp_tag.window.hi;
  assign rsp_data_bad = fmt_walk_rsp.data_uncorrectable != '0;

  assign rsp_info.data_bad = rsp_data_bad;
  assign rsp_info.desc_bad = fmt_walk_rsp.desc_uncorrectable;
  assign rsp_info.chain_end = fmt_walk_rsp.desc_uncorrectable || !fmt_walk_rsp.desc.next_valid ||
      rsp_past_window;
  assign rsp_info.chain_last = rsp_info.chain_end || !rsp_tag.expects_next;
  assign rsp_info.hits = rsp_tag.hits;
  assign rsp_info.window = rsp_tag.window;

  assign rsp_slot = lowest_free(store_free_q);
  assign rsp_keep_mask = page_keep_mask(
      fmt_walk_rsp.data, rsp_tag.hits, rsp_tag.window.lo, rsp_tag.window.hi
  );

  // Chase state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chase_busy_q    <= '0;
      chase_ready_q   <= '0;
      chase_reading_q <= '0;
    end else begin
      for (int chase = 0; chase < WalkChases; chase++) begin
        if (chase_alloc && tail_onehot_q[chase]) begin
          chase_busy_q[chase]    <= 1'b1;
          chase_ready_q[chase]   <= 1'b1;
          chase_reading_q[chase] <= 1'b1;
        end
      end
      for (int chase = 0; chase < WalkChases; chase++) begin
        if (chase_retire && head_onehot_q[chase]) begin
          chase_busy_q[chase] <= 1'b0;
        end
      end
      if (fmt_walk_rsp_page && !rsp_info.chain_last) begin
        chase_ready_q[rsp_tag.chase] <= 1'b1;
      end
      if (fmt_walk_rsp_page && rsp_info.chain_last) begin
        chase_reading_q[rsp_tag.chase] <= 1'b0;
      end
      if (fmt_walk_page_issue) begin
        for (int chase = 0; chase < WalkChases; chase++) begin
          if (issue_onehot[chase]) begin
            chase_ready_q[chase] <= 1'b0;
          end
        end
      end
    end
  end

  // Count a read off its chase a cycle after the issue, so the chase state does not wait for
  // the issue decision. A chase has one read in flight, and its response comes later still.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_step_q <= '0;
    end else begin
      issue_step_q <= fmt_walk_page_issue ? issue_onehot : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int chase = 0; chase < WalkChases; chase++) begin
        chase_q[chase] <= '0;
      end
    end else begin
      // Load the free tail chase in every cycle, so its wide enable does not wait for the chain
      // take. Its fields matter only once it is allocated.
      for (int chase = 0; chase < WalkChases; chase++) begin
        if (!chase_busy_q[chase] && tail_onehot_q[chase]) begin
          chase_q[chase].page <= chain_buf_out.chain.head;
          chase_q[chase].pages_left <= take_pages;
          chase_q[chase].hits_left <= take_hits;
          chase_q[chase].link <= pair_buf_out.link;
          chase_q[chase].window <= pair_buf_out.window;
        end else begin
          if (issue_step_q[chase]) begin
            chase_q[chase].pages_left <= chase_q[chase].pages_left - 1'b1;
            chase_q[chase].hits_left  <= chase_q[chase].hits_left -
                ChainHitsW'(chase_page_hits[chase]);
          end
          if (fmt_walk_rsp_page && rsp_tag.chase == chase_t'(chase)) begin
            chase_q[chase].page <= fmt_walk_rsp.desc.next_page;
          end
        end
      end
    end
  end

  // Write every page into a free slot with the hits its window keeps, and test in the next
  // cycle whether it keeps any
  always_ff @(posedge clk) begin
    if (fmt_walk_rsp_page) begin
      store_data_q[rsp_slot] <= fmt_walk_rsp.data;
      store_info_q[rsp_slot] <= rsp_info;
      store_keep_q[rsp_slot] <= rsp_keep_mask;
    end
  end

  // Keep a one-hot copy of the chase in the skip stage, so the read pick needs no compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_valid_q  <= 1'b0;
      skip_onehot_q <= '0;
    end else begin
      skip_valid_q  <= fmt_walk_rsp_page;
      skip_onehot_q <= fmt_walk_rsp_page ? WalkChases'(1) << rsp_tag.chase : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_chase_q <= '0;
      skip_slot_q <= '0;
      skip_keep_any_q <= 1'b0;
      skip_chain_last_q <= 1'b0;
      skip_drop_q <= 1'b0;
      skip_data_bad_q <= 1'b0;
    end else if (fmt_walk_rsp_page) begin
      skip_chase_q <= rsp_tag.chase;
      skip_slot_q <= rsp_slot;
      skip_keep_any_q <= rsp_keep_mask != '0;
      skip_chain_last_q <= rsp_info.chain_last;
      skip_drop_q <= fmt_walk_is_event && rsp_keep_mask == '0 && !rsp_info.chain_last;
      skip_data_bad_q <= rsp_data_bad;
    end
  end

  // Drop an event page that keeps no hit and is not the last of its walk. Its uncorrectable
  // data flag moves to the chain's next stored page, so the link block still reports it. The
  // decision is registered with the response, because the record's mode reaches too much logic
  // to join it here.
  assign skip_page   = skip_valid_q && skip_drop_q;
  assign skip_append = skip_valid_q && !skip_page;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chase_bad_q <= '0;
      store_carry_bad_q <= '0;
    end else begin
      if (chase_alloc) begin
        chase_bad_q[chase_tail_q] <= 1'b0;
      end
      if (skip_page && skip_data_bad_q) begin
        chase_bad_q[skip_chase_q] <= 1'b1;
      end
      if (skip_append) begin
        chase_bad_q[skip_chase_q] <= 1'b0;
        store_carry_bad_q[skip_slot_q] <= chase_bad_q[skip_chase_q];
      end
    end
  end

  // Count slots held by reads in flight and by stored pages. The late read issue only picks
  // between two sums.
  assign store_reserved_kept = store_reserved_q - store_count_t'(skip_page) - store_count_t'(drain);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_reserved_q <= '0;
    end else if (fmt_walk_page_issue || skip_page || drain) begin
      store_reserved_q <= fmt_walk_page_issue ? store_reserved_kept + 1'b1 : store_reserved_kept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_free_q <= '1;
    end else begin
      if (fmt_walk_rsp_page) begin
        store_free_q[rsp_slot] <= 1'b0;
      end
      if (skip_page) begin
        store_free_q[skip_slot_q] <= 1'b1;
      end
      if (drain) begin
        store_free_q[drain_slot] <= 1'b1;
      end
    end
  end

  // Link and unlink stored pages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int chase = 0; chase < WalkChases; chase++) begin
        list_head_q[chase]  <= '0;
        list_tail_q[chase]  <= '0;
        list_count_q[chase] <= '0;
      end
    end else begin
      for (int chase = 0; chase < WalkChases; chase++) begin
        logic append;
        logic unlink;
        append = skip_append && skip_chase_q == chase_t'(chase);
        unlink = drain && head_onehot_q[chase];
        if (append && (list_count_q[chase] == '0 ||
                       (unlink && list_count_q[chase] == store_count_t'(1)))) begin
          list_head_q[chase] <= skip_slot_q;
        end else if (unlink) begin
          list_head_q[chase] <= store_next_q[list_head_q[chase]];
        end
        if (append) begin
          list_tail_q[chase] <= skip_slot_q;
        end
        if (append != unlink) begin
          list_count_q[chase] <= append ? list_count_q[chase] + 1'b1 : list_count_q[chase] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (skip_append && list_count_q[skip_chase_q] != '0) begin
      store_next_q[list_tail_q[skip_chase_q]] <= skip_slot_q;
    end
  end

  // Drain the oldest chain's pages
  assign drain_slot = list_head_q[chase_head_q];
  assign drain = list_count_q[chase_head_q] != '0 && (!out_valid_q || filter_walk_page_pop);
  assign chase_retire = drain && drain_info.chain_last;

  always_comb begin
    drain_info = store_info_q[drain_slot];
    drain_info.data_bad = drain_info.data_bad || store_carry_bad_q[drain_slot];
  end

  // Keep one-hot copies of the oldest and next chase and the mask from the oldest up, so the read
  // pick needs no decode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chase_head_q  <= '0;
      chase_next_q  <= chase_t'(1);
      head_onehot_q <= WalkChases'(1);
      next_onehot_q <= WalkChases'(2);
      head_above_q  <= '1;
    end else if (chase_retire) begin
      chase_head_q  <= chase_next_q;
      chase_next_q  <= chase_next_q + 1'b1;
      head_onehot_q <= next_onehot_q;
      next_onehot_q <= {next_onehot_q[WalkChases-2:0], next_onehot_q[WalkChases-1]};
      head_above_q  <= head_onehot_q[WalkChases-1] ? '1 : head_above_q << 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (drain || filter_walk_page_pop) begin
      out_valid_q <= drain;
    end
  end

  // Load the page whenever the stage is free, so the wide enable does not wait for the list
  // count, and let the valid tell whether a page was drained
  assign out_load = !out_valid_q || filter_walk_page_pop;

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data_q <= store_data_q[drain_slot];
      out_info_q <= drain_info;
      out_keep_q <= store_keep_q[drain_slot];
    end
  end

  assign walk_filter_page_valid = out_valid_q;
  assign walk_filter_page_data = out_data_q;
  assign walk_filter_page_info = out_info_q;
  assign walk_filter_page_keep = out_keep_q;

  // Queue block jobs
  assign block_buf_push = take_chain && !pair_buf_out.drop;
  assign block_buf_in.link = pair_buf_out.link;
  assign block_buf_in.hits = take_hits;
  assign block_buf_in.desc_bad = take_bad;
  assign block_buf_in.has_pages = take_hits != '0;
  assign block_buf_in.link_last = pair_buf_out.link_last;

  bw_fifo #(
      .WIDTH($bits(block_job_t)),
      .DEPTH(BlockBufDepth),
      .HEAD_REG(1'b1)
  ) u_block_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(block_buf_push),
      .in_ready(block_buf_in_ready),
      .in_data(block_buf_in),
      .out_valid(block_buf_out_valid),
      .out_ready(emit_walk_block_pop),
      .out_data(walk_emit_block),
      .count(block_buf_count)
  );

  // Keep the queue's empty and full flags in registers of their own. Decoding them from the count
  // put the count in front of the chain take and the emitter, and through them into the queue's
  // head register and the filter's wide output stage.
  assign block_buf_pop = block_valid_q && emit_walk_block_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_valid_q <= 1'b0;
      block_room_q  <= 1'b1;
    end else if (block_buf_push != block_buf_pop) begin
      block_valid_q <= block_buf_push || block_buf_count != BlockCountW'(1);
      block_room_q  <= block_buf_pop || block_buf_count != BlockCountW'(BlockBufDepth - 1);
    end
  end

  assign walk_emit_block_valid  = block_valid_q;

  assign walk_emit_chains_taken = fmt_walk_pairs_done && !pair_buf_valid;

endmodule
