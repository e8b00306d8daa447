// Page assembly

module bw_page_assembly
  import bw_pkg::*;
(

    input logic clk,
    input logic rst_n,

    // Items and tokens from the router, lane 0 first
    input logic [1:0] rtr_pa_valid,
    input rtr_item_t [1:0] rtr_pa_item,
    output logic pa_rtr_ready,

    // Ready queue
    input  logic  [1:0] bm_pa_page_valid,
    input  page_t [1:0] bm_pa_page,
    output logic  [1:0] pa_bm_page_take,

    // Ordered write path
    output logic pa_bm_wr_valid,
    output wr_req_t pa_bm_wr,
    input logic bm_pa_wr_ready,

    // Reports to the slice table
    output logic  pa_st_chain_valid,
    output slot_t pa_st_chain_slot,
    output link_t pa_st_chain_link,
    output logic  pa_st_trunc_valid,
    output slot_t pa_st_trunc_slot,

    // Pages started, per slot
    output logic  [1:0] pa_st_page_valid,
    output slot_t [1:0] pa_st_page_slot,

    // Hit outcomes
    output logic [1:0] pa_mon_valid,
    output hit_event_t [1:0] pa_mon_event
);

  logic local_rst_n;

  // Register the core reset inside the unit
  bw_reset_stage u_reset_stage (
      .clk(clk),
      .rst_n(rst_n),
      .rst_stage_n(local_rst_n)
  );

  localparam int unsigned Lanes = 2;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned Pushes = Lanes;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned ClaimW = QueueCountW + 1;
  localparam int unsigned FillW = $clog2(HitsPerPage + 1);
  localparam int unsigned WordW = $clog2(HitsPerPage);

  typedef logic [HitsPerPage-1:0][HitWordW-1:0] page_words_t;

  typedef struct packed {
    logic active;
    slot_t slot;
    page_t page;
    logic [FillW-1:0] fill;
    tick_t first_tick;
    page_t head;
    logic [ChainPagesW-1:0] pages;
    logic [ChainHitsW-1:0] hits;
  } chain_state_t;

  logic alive_q;
  logic ready_q;
  logic ready_d;

  // Per-link staging
  chain_state_t [NumLinks-1:0] chain_q;
  page_words_t [NumLinks-1:0] words_q;

  // Truncated slots
  slot_mask_t slot_trunc_q;
  slot_mask_t slot_trunc_d;
  slot_mask_t trunc_unreported_q;
  slot_mask_t trunc_unreported_d;
  logic trunc_report_valid_q;
  slot_t trunc_report_slot_q;

  // Close walk
  logic walk_busy_q;
  logic walk_loaded_q;
  slot_t walk_slot_q;
  logic walk_left_q;
  link_t walk_link_q;
  logic [NumLinks-1:0] walk_pending_q;
  logic [NumLinks-1:0] walk_chains;
  logic [NumLinks-1:0] walk_rest;
  logic [NumLinks-1:0] walk_search;
  logic walk_search_any;
  link_t walk_search_first;
  logic walk_load;
  link_t walk_link;
  logic walk_match;
  logic walk_step;
  logic walk_finalize;
  logic walk_flush;
  logic walk_start;

  // Read stage
  logic [Lanes-1:0] lane_accept;
  logic [Lanes-1:0] read_valid;
  link_t [Lanes-1:0] read_link;
  chain_state_t [Lanes-1:0] read_chain;
  logic [Lanes-1:0] read_slot_trunc;
  logic [Lanes-1:0] read_slot_differs;
  slot_t [Lanes-1:0] item_chain_slot;
  logic [Lanes-1:0] read_page_full;
  logic read_walk_match;
  logic read_same_slot;
  logic [Lanes-1:0] decide_claim;
  logic [ClaimW-1:0] queue_claimed;
  logic [ClaimW-1:0] read_pushes;

  // Decide stage registers
  logic [Lanes-1:0] valid_s2;
  rtr_item_t [Lanes-1:0] item_s2;
  link_t [Lanes-1:0] link_s2;
  chain_state_t [Lanes-1:0] chain_s2;
  logic [Lanes-1:0] slot_trunc_s2;
  logic [Lanes-1:0] slot_differs_s2;
  logic [Lanes-1:0] page_full_s2;
  logic walk_match_s2;
  logic same_slot_s2;
  logic walk_step_s2;
  logic walk_flush_s2;

  // Give the flush's wide loads their own flops, so the copy that reaches the queue claim and the
  // walk's next state drives only that claim. keep stops synthesis from merging equal registers.
  (* keep *) logic walk_flush_push_s2;
  (* keep *) logic walk_flush_trunc_s2;

  // Decide stage
  logic [Lanes-1:0] lane_live;
  logic [Lanes-1:0] lane_valid;
  link_t [Lanes-1:0] lane_link;
  rtr_item_t [Lanes-1:0] lane_item;
  chain_state_t [Lanes-1:0] lane_chain;
  page_words_t [Lanes-1:0] lane_words;
  logic [Lanes-1:0] lane_is_hit;
  logic [Lanes-1:0] lane_finalize;
  logic [Lanes-1:0] lane_keep;
  logic [Lanes-1:0] lane_slot_trunc;
  logic [Lanes-1:0] lane_need_page;
  logic lane_need_page_alone;
  logic [Lanes-1:0] lane_offered;
  page_t [Lanes-1:0] lane_new_page;
  logic [Lanes-1:0] lane_take;
  logic [Lanes-1:0] lane_trunc_new;
  logic [Lanes-1:0] lane_placed;
  logic [Lanes-1:0] lane_full_write;
  logic [Lanes-1:0] lane_page_full;
  logic [Lanes-1:0][WordW-1:0] lane_word_index;
  logic [Lanes-1:0][HitWordW-1:0] lane_word;
  logic [Lanes-1:0] lane_start_chain;
  logic [Lanes-1:0] lane_chain_write;
  chain_state_t [Lanes-1:0] lane_chain_next;

  // Write queue
  logic [Pushes-1:0] push_valid;
  wr_req_t [Pushes-1:0] push_data;
  logic [QueueCountW-1:0] queue_count;
  logic wr_fire;

  // Outcome reports
  logic [Lanes-1:0] mon_valid_q;
  hit_event_t [Lanes-1:0] mon_event_q;
  logic chain_report_valid_q;
  slot_t chain_report_slot_q;
  link_t chain_report_link_q;
  logic [Lanes-1:0] page_report_valid_q;
  slot_t [Lanes-1:0] page_report_slot_q;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign pa_rtr_ready = ready_q;
  assign lane_accept = rtr_pa_valid & {Lanes{ready_q}};

  // Count the queue entries already claimed. Each decide lane claims one entry for a chain it
  // may end or a page it may fill, judged from its registers alone, so no decision of that
  // stage reaches the read stage through the queue count.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      decide_claim[lane] = valid_s2[lane] && chain_s2[lane].active && (slot_differs_s2[lane] ||
          (item_s2[lane].kind == RTR_HIT && page_full_s2[lane]));
    end
    if (walk_step_s2 && walk_match_s2 && chain_s2[0].active) begin
      decide_claim[0] = 1'b1;
    end
  end

  assign queue_claimed = ClaimW'(queue_count) + ClaimW'(decide_claim[0]) +
      ClaimW'(decide_claim[1]) + ClaimW'(walk_flush_s2);

  // Step the close walk over the links that hold a chain in its slot. The set is taken in the
  // cycle after the close, once every item ahead of the token has written its chain. A close
  // token only comes on lane 0 with lane 1 empty, and input stays stopped until the flush, so
  // every link in the set still holds its chain when the walk steps it.
  assign walk_start = lane_accept[0] && rtr_pa_item[0].kind == RTR_CLOSE;
  assign walk_load = walk_busy_q && !walk_loaded_q;
  assign walk_link = walk_link_q;
  assign walk_step = walk_busy_q && walk_loaded_q && walk_left_q &&
      queue_claimed < ClaimW'(QueueDepth);
  assign walk_flush = walk_busy_q && walk_loaded_q && !walk_left_q &&
      queue_claimed < ClaimW'(QueueDepth);

  // Find the next link to walk. The pending set keeps the link being stepped and drops it by
  // its index, which keeps a carry chain off this path.
  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      walk_chains[link] = chain_q[link].active && chain_q[link].slot == walk_slot_q;
      walk_rest[link] = walk_pending_q[link] && walk_link_q != LinkW'(link);
    end
    walk_search = walk_load ? walk_chains : walk_rest;
    walk_search_any = |walk_search;
    walk_search_first = '0;
    for (int link = NumLinks - 1; link >= 0; link--) begin
      if (walk_search[link]) begin
        walk_search_first = LinkW'(link);
      end
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      walk_busy_q    <= 1'b0;
      walk_loaded_q  <= 1'b0;
      walk_slot_q    <= '0;
      walk_left_q    <= 1'b0;
      walk_link_q    <= '0;
      walk_pending_q <= '0;
    end else if (walk_start) begin
      walk_busy_q   <= 1'b1;
      walk_loaded_q <= 1'b0;
      walk_slot_q   <= rtr_pa_item[0].slot;
    end else if (walk_flush) begin
      walk_busy_q <= 1'b0;
    end else if (walk_load || walk_step) begin
      walk_loaded_q  <= 1'b1;
      walk_left_q    <= walk_search_any;
      walk_link_q    <= walk_search_first;
      walk_pending_q <= walk_search;
    end
  end

  // Read each lane's chain state. Lane 0 carries the walk while input is stopped, and the state
  // is read through one-hot muxes because only 24 of 32 indexes exist. The chain of a link that
  // the decide stage holds is taken from that stage's new state instead, written or not.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      read_link[lane]  = rtr_pa_item[lane].link;
      read_valid[lane] = lane_accept[lane] && rtr_pa_item[lane].kind != RTR_CLOSE;
    end
    if (walk_busy_q) begin
      read_link[0] = walk_link;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      read_chain[lane] = '0;
      for (int link = 0; link < NumLinks; link++) begin
        if (read_link[lane] == LinkW'(link)) begin
          read_chain[lane] = read_chain[lane] | chain_q[link];
        end
      end
      if (lane_live[0] && lane_link[0] == read_link[lane]) begin
        read_chain[lane] = lane_chain_next[0];
      end else if (lane_live[1] && lane_link[1] == read_link[lane]) begin
        read_chain[lane] = lane_chain_next[1];
      end
    end
  end

  // Precompare the chain state
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      read_page_full[lane] = read_chain[lane].fill == FillW'(HitsPerPage);
    end
    read_same_slot  = rtr_pa_item[0].slot == rtr_pa_item[1].slot;
  end

  // Read each item's slot by its own link. Input is stopped for the whole walk, so lane 0 can
  // skip the walked link here and the busy flag stays off this path.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      item_chain_slot[lane] = '0;
      for (int link = 0; link < NumLinks; link++) begin
        if (rtr_pa_item[lane].link == LinkW'(link)) begin
          item_chain_slot[lane] = item_chain_slot[lane] | chain_q[link].slot;
        end
      end
      if (lane_live[0] && lane_link[0] == rtr_pa_item[lane].link) begin
        item_chain_slot[lane] = lane_chain_next[0].slot;
      end else if (lane_live[1] && lane_link[1] == rtr_pa_item[lane].link) begin
        item_chain_slot[lane] = lane_chain_next[1].slot;
      end
      read_slot_differs[lane] = item_chain_slot[lane] != rtr_pa_item[lane].slot;
    end
  end

  // Match the walked slot against every link before the link is picked. The walk reads by its
  // own link register, because the match counts only on a walk step, and the busy flag then
  // stays off this path.
  always_comb begin
    read_walk_match = 1'b0;
    for (int link = 0; link < NumLinks; link++) begin
      if (walk_link == LinkW'(link)) begin
        read_walk_match = read_walk_match | (chain_q[link].slot == walk_slot_q);
      end
    end
    if (lane_live[0] && lane_link[0] == walk_link) begin
      read_walk_match = lane_chain_next[0].slot == walk_slot_q;
    end else if (lane_live[1] && lane_link[1] == walk_link) begin
      read_walk_match = lane_chain_next[1].slot == walk_slot_q;
    end
  end

  // Read the truncated flags
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      read_slot_trunc[lane] = slot_trunc_q[rtr_pa_item[lane].slot] ||
          (lane_trunc_new[0] && lane_item[0].slot == rtr_pa_item[lane].slot) ||
          (lane_trunc_new[1] && lane_item[1].slot == rtr_pa_item[lane].slot);
      if (walk_flush_trunc_s2 && walk_slot_q == rtr_pa_item[lane].slot) begin
        read_slot_trunc[lane] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      valid_s2 <= '0;
      item_s2 <= '0;
      link_s2 <= '0;
      chain_s2 <= '0;
      slot_trunc_s2 <= '0;
      slot_differs_s2 <= '0;
      page_full_s2 <= '0;
      walk_match_s2 <= 1'b0;
      same_slot_s2 <= 1'b0;
      walk_step_s2 <= 1'b0;
      walk_flush_s2 <= 1'b0;
      walk_flush_push_s2 <= 1'b0;
      walk_flush_trunc_s2 <= 1'b0;
    end else begin
      valid_s2 <= read_valid;
      item_s2 <= rtr_pa_item;
      link_s2 <= read_link;
      chain_s2 <= read_chain;
      slot_trunc_s2 <= read_slot_trunc;
      slot_differs_s2 <= read_slot_differs;
      page_full_s2 <= read_page_full;
      walk_match_s2 <= read_walk_match;
      same_slot_s2 <= read_same_slot;
      walk_step_s2 <= walk_step;
      walk_flush_s2 <= walk_flush;
      walk_flush_push_s2 <= walk_flush;
      walk_flush_trunc_s2 <= walk_flush;
    end
  end

  // Select the decide stage's lanes. A live lane holds the stored state of its link.
  assign lane_live = {valid_s2[1], valid_s2[0] || walk_step_s2};

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_item[lane]  = item_s2[lane];
      lane_link[lane]  = link_s2[lane];
      lane_valid[lane] = valid_s2[lane];
      lane_chain[lane] = chain_s2[lane];
      lane_words[lane] = '0;
      for (int link = 0; link < NumLinks; link++) begin
        if (lane_link[lane] == LinkW'(link)) begin
          lane_words[lane] = lane_words[lane] | words_q[link];
        end
      end
      lane_is_hit[lane] = lane_valid[lane] && lane_item[lane].kind == RTR_HIT;
      lane_word[lane]   = {1'b0, lane_item[lane].tick, lane_item[lane].payload};
    end
  end

  // Finalize walked chains
  assign walk_match = lane_chain[0].active && walk_match_s2;
  assign walk_finalize = walk_step_s2 && walk_match;

  // Decide each lane. A hit that needs a page and finds none truncates its slot, and lane 1 sees
  // a truncation made by lane 0 in the same cycle.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_finalize[lane] = lane_valid[lane] && lane_chain[lane].active &&
          slot_differs_s2[lane];
      lane_keep[lane] = lane_valid[lane] && lane_chain[lane].active && !lane_finalize[lane];
      lane_page_full[lane] = page_full_s2[lane];
      lane_slot_trunc[lane] = slot_trunc_s2[lane];
    end
    lane_finalize[0] = lane_finalize[0] || walk_finalize;

    lane_need_page[0] = lane_is_hit[0] && !lane_slot_trunc[0] &&
        (!lane_keep[0] || lane_page_full[0]);
    lane_offered[0] = bm_pa_page_valid[0];
    lane_new_page[0] = bm_pa_page[0];
    lane_take[0] = lane_need_page[0] && lane_offered[0];
    lane_trunc_new[0] = lane_need_page[0] && !lane_offered[0];

    lane_slot_trunc[1] = lane_slot_trunc[1] ||
        (lane_trunc_new[0] && same_slot_s2);
    lane_need_page[1] = lane_is_hit[1] && !lane_slot_trunc[1] &&
        (!lane_keep[1] || lane_page_full[1]);
    lane_offered[1] = lane_take[0] ? bm_pa_page_valid[1] : bm_pa_page_valid[0];
    lane_new_page[1] = lane_take[0] ? bm_pa_page[1] : bm_pa_page[0];
    lane_take[1] = lane_need_page[1] && lane_offered[1];
    lane_trunc_new[1] = lane_need_page[1] && !lane_offered[1];

    for (int lane = 0; lane < Lanes; lane++) begin
      lane_placed[lane] = lane_is_hit[lane] && !lane_slot_trunc[lane] && !lane_trunc_new[lane];
      lane_full_write[lane] = lane_placed[lane] && lane_keep[lane] && lane_page_full[lane];
      lane_word_index[lane] = lane_need_page[lane] ? '0 : lane_chain[lane].fill[WordW-1:0];
    end
  end

  // Form the takes with the ready queue's valid flags last, because they arrive late and the
  // takes leave as outputs in the same cycle. While page 0 is offered lane 0 truncates nothing,
  // so lane 1 needs a page exactly when it would with lane 0 absent.
  assign lane_need_page_alone = lane_is_hit[1] && !slot_trunc_s2[1] &&
      (!lane_keep[1] || lane_page_full[1]);
  assign pa_bm_page_take[0] = bm_pa_page_valid[0] && (lane_need_page[0] || lane_need_page_alone);
  assign pa_bm_page_take[1] = bm_pa_page_valid[0] && bm_pa_page_valid[1] && lane_need_page[0] &&
      lane_need_page_alone;

  // Build writes, lane 0 first
  always_comb begin
    push_valid = '0;
    push_data  = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      push_data[lane].kind = lane_finalize[lane] ? WR_LAST : WR_PAGE;
      push_data[lane].page = lane_chain[lane].page;
      for (int word = 0; word < HitsPerPage; word++) begin
        if (FillW'(word) < lane_chain[lane].fill) begin
          push_data[lane].data[word*HitWordW+:HitWordW] = lane_words[lane][word];
        end
      end
      push_data[lane].desc.next_valid = !lane_finalize[lane];
      push_data[lane].desc.next_page = lane_finalize[lane] ? '0 : lane_new_page[lane];
      push_data[lane].desc.hit_count = lane_chain[lane].fill;
      push_data[lane].desc.first_tick = lane_chain[lane].first_tick;
      push_data[lane].slot = lane_chain[lane].slot;
      push_data[lane].link = lane_link[lane];
      push_data[lane].chain.head = lane_chain[lane].head;
      push_data[lane].chain.tail = lane_chain[lane].page;
      push_data[lane].chain.pages = lane_chain[lane].pages;
      push_data[lane].chain.hits = lane_chain[lane].hits;
      push_valid[lane] = lane_finalize[lane] || lane_full_write[lane];
    end

    if (walk_flush_push_s2) begin
      push_data[0] = '0;
      push_data[0].kind = WR_FLUSH;
      push_data[0].slot = walk_slot_q;
      push_valid[0] = 1'b1;
    end
  end

  bw_page_assembly_wrq #(
      .DEPTH (QueueDepth),
      .PUSHES(Pushes)
  ) u_wrq (
      .clk(clk),
      .rst_n(local_rst_n),
      .push_valid(push_valid),
      .push_data(push_data),
      .out_valid(pa_bm_wr_valid),
      .out_ready(bm_pa_wr_ready),
      .out_data(pa_bm_wr),
      .count(queue_count)
  );

  // Stop input during a walk, and while the queue lacks room for what the decide stage and the
  // read stage may push plus one write per lane
  assign read_pushes = ClaimW'(read_valid[0]) + ClaimW'(read_valid[1]) + ClaimW'(walk_step) +
      ClaimW'(walk_flush);
  assign ready_d = alive_q && !(walk_start || (walk_busy_q && !walk_flush)) &&
      queue_claimed + read_pushes <= ClaimW'(QueueDepth - Pushes);

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_d;
    end
  end

  // Form new chain states
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_start_chain[lane] = lane_take[lane] &&
          (lane_finalize[lane] || !lane_chain[lane].active);
      lane_chain_write[lane] = lane_finalize[lane] || lane_placed[lane];
      lane_chain_next[lane] = lane_chain[lane];
      if (lane_finalize[lane]) begin
        lane_chain_next[lane].active = 1'b0;
      end
      if (lane_placed[lane]) begin
        if (lane_start_chain[lane]) begin
          lane_chain_next[lane].active = 1'b1;
          lane_chain_next[lane].slot = lane_item[lane].slot;
          lane_chain_next[lane].head = lane_new_page[lane];
          lane_chain_next[lane].page = lane_new_page[lane];
          lane_chain_next[lane].fill = FillW'(1);
          lane_chain_next[lane].first_tick = lane_item[lane].tick;
          lane_chain_next[lane].pages = ChainPagesW'(1);
          lane_chain_next[lane].hits = ChainHitsW'(1);
        end else if (lane_take[lane]) begin
          lane_chain_next[lane].page = lane_new_page[lane];
          lane_chain_next[lane].fill = FillW'(1);
          lane_chain_next[lane].first_tick = lane_item[lane].tick;
          lane_chain_next[lane].pages = lane_chain[lane].pages + 1'b1;
          lane_chain_next[lane].hits = lane_chain[lane].hits + 1'b1;
        end else begin
          lane_chain_next[lane].fill = lane_chain[lane].fill + 1'b1;
          lane_chain_next[lane].hits = lane_chain[lane].hits + 1'b1;
        end
      end
    end
  end

  // Write chain state and hits
  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    logic [Lanes-1:0] hit_lane;

    always_comb begin
      for (int lane = 0; lane < Lanes; lane++) begin
        hit_lane[lane] = lane_link[lane] == LinkW'(link);
      end
    end

    always_ff @(posedge clk or negedge local_rst_n) begin
      if (!local_rst_n) begin
        chain_q[link] <= '0;
      end else if (hit_lane[0] && lane_chain_write[0]) begin
        chain_q[link] <= lane_chain_next[0];
      end else if (hit_lane[1] && lane_chain_write[1]) begin
        chain_q[link] <= lane_chain_next[1];
      end
    end

    always_ff @(posedge clk) begin
      if (hit_lane[0] && lane_placed[0]) begin
        words_q[link][lane_word_index[0]] <= lane_word[0];
      end else if (hit_lane[1] && lane_placed[1]) begin
        words_q[link][lane_word_index[1]] <= lane_word[1];
      end
    end
  end

  // Track truncated slots
  always_comb begin
    slot_trunc_d = slot_trunc_q;
    trunc_unreported_d = trunc_unreported_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane_trunc_new[lane]) begin
        slot_trunc_d[lane_item[lane].slot] = 1'b1;
        trunc_unreported_d[lane_item[lane].slot] = 1'b1;
      end
    end
    if (walk_flush_trunc_s2) begin
      slot_trunc_d[walk_slot_q] = 1'b0;
    end
    if (trunc_report_valid_q) begin
      trunc_unreported_d[trunc_report_slot_q] = 1'b0;
    end
  end

  // Report truncated slots
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      slot_trunc_q <= '0;
      trunc_unreported_q <= '0;
      trunc_report_valid_q <= 1'b0;
      trunc_report_slot_q <= '0;
    end else begin
      slot_trunc_q <= slot_trunc_d;
      trunc_unreported_q <= trunc_unreported_d;
      trunc_report_valid_q <= 1'b0;
      for (int slot = NumSlots - 1; slot >= 0; slot--) begin
        if (trunc_unreported_q[slot] && !(trunc_report_valid_q &&
                                          trunc_report_slot_q == SlotW'(slot))) begin
          trunc_report_valid_q <= 1'b1;
          trunc_report_slot_q  <= SlotW'(slot);
        end
      end
    end
  end

  assign pa_st_trunc_valid = trunc_report_valid_q;
  assign pa_st_trunc_slot = trunc_report_slot_q;

  // Report chains as descriptors leave
  assign wr_fire = pa_bm_wr_valid && bm_pa_wr_ready;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      chain_report_valid_q <= 1'b0;
      chain_report_slot_q  <= '0;
      chain_report_link_q  <= '0;
    end else begin
      chain_report_valid_q <= wr_fire && pa_bm_wr.kind == WR_LAST;
      if (wr_fire && pa_bm_wr.kind == WR_LAST) begin
        chain_report_slot_q <= pa_bm_wr.slot;
        chain_report_link_q <= pa_bm_wr.link;
      end
    end
  end

  assign pa_st_chain_valid = chain_report_valid_q;
  assign pa_st_chain_slot  = chain_report_slot_q;
  assign pa_st_chain_link  = chain_report_link_q;

  // Report pages taken
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      page_report_valid_q <= '0;
    end else begin
      page_report_valid_q <= lane_take;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane_take[lane]) begin
        page_report_slot_q[lane] <= lane_item[lane].slot;
      end
    end
  end

  assign pa_st_page_valid = page_report_valid_q;
  assign pa_st_page_slot  = page_report_slot_q;

  // Report hit outcomes
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      mon_valid_q <= '0;
      mon_event_q <= '0;
    end else begin
      mon_valid_q <= lane_is_hit;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (lane_is_hit[lane]) begin
          mon_event_q[lane].link <= lane_link[lane];
          mon_event_q[lane].outcome <= lane_placed[lane] ? DROP_NONE : DROP_TRUNCATED;
        end
      end
    end
  end

  assign pa_mon_valid = mon_valid_q;
  assign pa_mon_event = mon_event_q;

endmodule
