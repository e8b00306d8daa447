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

    // Chain and truncation reports to the slice table
    output logic  pa_st_chain_valid,
    output slot_t pa_st_chain_slot,
    output link_t pa_st_chain_link,
    output logic  pa_st_trunc_valid,
    output slot_t pa_st_trunc_slot,

    // Hit outcomes
    output logic [1:0] pa_mon_valid,
    output hit_event_t [1:0] pa_mon_event
);

  localparam int unsigned Lanes = 2;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned Pushes = 2 * Lanes;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned FillW = $clog2(HitsPerPage + 1);
  localparam int unsigned WordW = $clog2(HitsPerPage);
  localparam int unsigned WalkW = $clog2(NumLinks + 1);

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
  slot_t walk_slot_q;
  logic [WalkW-1:0] walk_index_q;
  link_t walk_link;
  logic walk_match;
  logic walk_step;
  logic walk_finalize;
  logic walk_flush;
  logic walk_start;

  // Lanes
  logic [Lanes-1:0] lane_accept;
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
  logic [Lanes-1:0] lane_offered;
  page_t [Lanes-1:0] lane_new_page;
  logic [Lanes-1:0] lane_take;
  logic [Lanes-1:0] lane_trunc_new;
  logic [Lanes-1:0] lane_placed;
  logic [Lanes-1:0] lane_full_write;
  logic [Lanes-1:0] lane_page_full;
  logic [Lanes-1:0][WordW-1:0] lane_word_index;
  logic [Lanes-1:0][HitWordW-1:0] lane_word;

  // Write queue
  logic [Pushes-1:0] push_valid;
  wr_req_t [Pushes-1:0] push_data;
  logic [QueueCountW-1:0] queue_count;
  logic [QueueCountW-1:0] queue_count_next;
  logic wr_fire;

  // Outcome reports
  logic [Lanes-1:0] mon_valid_q;
  hit_event_t [Lanes-1:0] mon_event_q;
  logic chain_report_valid_q;
  slot_t chain_report_slot_q;
  link_t chain_report_link_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign pa_rtr_ready = ready_q;
  assign lane_accept = rtr_pa_valid & {Lanes{ready_q}};

  // Step the close walk
  assign walk_link = walk_index_q[LinkW-1:0];
  assign walk_match = walk_index_q < WalkW'(NumLinks) && lane_chain[0].active &&
      lane_chain[0].slot == walk_slot_q;
  assign walk_step = walk_busy_q && walk_index_q < WalkW'(NumLinks) &&
      (!walk_match || queue_count <= QueueCountW'(QueueDepth - 2));
  assign walk_finalize = walk_step && walk_match;
  assign walk_flush = walk_busy_q && walk_index_q == WalkW'(NumLinks) &&
      queue_count < QueueCountW'(QueueDepth);
  assign walk_start = lane_accept[0] && rtr_pa_item[0].kind == RTR_CLOSE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy_q  <= 1'b0;
      walk_slot_q  <= '0;
      walk_index_q <= '0;
    end else if (walk_start) begin
      walk_busy_q  <= 1'b1;
      walk_slot_q  <= rtr_pa_item[0].slot;
      walk_index_q <= '0;
    end else if (walk_flush) begin
      walk_busy_q <= 1'b0;
    end else if (walk_step) begin
      walk_index_q <= walk_index_q + 1'b1;
    end
  end

  // Select each lane's link. Lane 0 carries the walk while input is stopped, and the state is
  // read through one-hot muxes because only 24 of 32 indexes exist.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_item[lane]  = rtr_pa_item[lane];
      lane_link[lane]  = rtr_pa_item[lane].link;
      lane_valid[lane] = lane_accept[lane] && rtr_pa_item[lane].kind != RTR_CLOSE;
    end
    if (walk_busy_q) begin
      lane_link[0] = walk_link;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_chain[lane] = '0;
      lane_words[lane] = '0;
      for (int link = 0; link < NumLinks; link++) begin
        if (lane_link[lane] == LinkW'(link)) begin
          lane_chain[lane] = lane_chain[lane] | chain_q[link];
          lane_words[lane] = lane_words[lane] | words_q[link];
        end
      end
      lane_is_hit[lane] = lane_valid[lane] && lane_item[lane].kind == RTR_HIT;
      lane_word[lane]   = {1'b0, lane_item[lane].tick, lane_item[lane].payload};
    end
  end

  // Decide each lane. A hit that needs a page and finds none truncates its slot, and lane 1 sees
  // a truncation made by lane 0 in the same cycle.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_finalize[lane] = lane_valid[lane] && lane_chain[lane].active &&
          lane_chain[lane].slot != lane_item[lane].slot;
      lane_keep[lane] = lane_valid[lane] && lane_chain[lane].active && !lane_finalize[lane];
      lane_page_full[lane] = lane_chain[lane].fill == FillW'(HitsPerPage);
      lane_slot_trunc[lane] = slot_trunc_q[lane_item[lane].slot];
    end
    lane_finalize[0] = lane_finalize[0] || walk_finalize;

    lane_need_page[0] = lane_is_hit[0] && !lane_slot_trunc[0] &&
        (!lane_keep[0] || lane_page_full[0]);
    lane_offered[0] = bm_pa_page_valid[0];
    lane_new_page[0] = bm_pa_page[0];
    lane_take[0] = lane_need_page[0] && lane_offered[0];
    lane_trunc_new[0] = lane_need_page[0] && !lane_offered[0];

    lane_slot_trunc[1] = lane_slot_trunc[1] ||
        (lane_trunc_new[0] && lane_item[0].slot == lane_item[1].slot);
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

  assign pa_bm_page_take[0] = lane_take[0] || lane_take[1];
  assign pa_bm_page_take[1] = lane_take[0] && lane_take[1];

  // Build the writes, lane 0 first
  always_comb begin
    push_valid = '0;
    push_data  = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      push_data[2*lane].kind = WR_PAGE;
      push_data[2*lane].page = lane_chain[lane].page;
      for (int word = 0; word < HitsPerPage; word++) begin
        if (FillW'(word) < lane_chain[lane].fill) begin
          push_data[2*lane].data[word*HitWordW+:HitWordW] = lane_words[lane][word];
        end
      end
      push_data[2*lane].desc.next_valid = !lane_finalize[lane];
      push_data[2*lane].desc.next_page = lane_finalize[lane] ? '0 : lane_new_page[lane];
      push_data[2*lane].desc.hit_count = lane_chain[lane].fill;
      push_data[2*lane].desc.first_tick = lane_chain[lane].first_tick;
      push_data[2*lane].slot = lane_chain[lane].slot;
      push_data[2*lane].link = lane_link[lane];
      push_valid[2*lane] = lane_finalize[lane] || lane_full_write[lane];

      push_data[2*lane+1].kind = WR_CHAIN;
      push_data[2*lane+1].slot = lane_chain[lane].slot;
      push_data[2*lane+1].link = lane_link[lane];
      push_data[2*lane+1].chain.head = lane_chain[lane].head;
      push_data[2*lane+1].chain.tail = lane_chain[lane].page;
      push_data[2*lane+1].chain.pages = lane_chain[lane].pages;
      push_data[2*lane+1].chain.hits = lane_chain[lane].hits;
      push_valid[2*lane+1] = lane_finalize[lane];
    end

    if (walk_flush) begin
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
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_data(push_data),
      .out_valid(pa_bm_wr_valid),
      .out_ready(bm_pa_wr_ready),
      .out_data(pa_bm_wr),
      .count(queue_count),
      .count_next(queue_count_next)
  );

  // Stop input during a walk and while the queue lacks room for two finalizes
  assign ready_d = alive_q && !(walk_start || (walk_busy_q && !walk_flush)) &&
      queue_count_next <= QueueCountW'(QueueDepth - Pushes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_d;
    end
  end

  // Update chain state
  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    logic [Lanes-1:0] hit_lane;
    logic [Lanes-1:0] placed_lane;
    logic finalize;
    logic new_page;
    logic start_chain;
    logic [Lanes-1:0] take_lane;
    slot_t item_slot;
    tick_t item_tick;
    chain_state_t chain_d;
    logic [WordW-1:0] word_index;
    logic [HitWordW-1:0] word;

    always_comb begin
      for (int lane = 0; lane < Lanes; lane++) begin
        hit_lane[lane] = lane_link[lane] == LinkW'(link);
        placed_lane[lane] = hit_lane[lane] && lane_placed[lane];
        take_lane[lane] = hit_lane[lane] && lane_take[lane];
      end
      finalize = (hit_lane[0] && lane_finalize[0]) || (hit_lane[1] && lane_finalize[1]);
      item_slot = placed_lane[1] ? lane_item[1].slot : lane_item[0].slot;
      item_tick = placed_lane[1] ? lane_item[1].tick : lane_item[0].tick;
      new_page = |take_lane;
      word_index = placed_lane[1] ? lane_word_index[1] : lane_word_index[0];
      word = placed_lane[1] ? lane_word[1] : lane_word[0];
      start_chain = new_page && (finalize || !chain_q[link].active);

      chain_d = chain_q[link];
      if (finalize) begin
        chain_d.active = 1'b0;
      end
      if (|placed_lane) begin
        if (start_chain) begin
          chain_d.active = 1'b1;
          chain_d.slot = item_slot;
          chain_d.head = placed_lane[1] ? lane_new_page[1] : lane_new_page[0];
          chain_d.page = chain_d.head;
          chain_d.fill = FillW'(1);
          chain_d.first_tick = item_tick;
          chain_d.pages = ChainPagesW'(1);
          chain_d.hits = ChainHitsW'(1);
        end else if (new_page) begin
          chain_d.page = placed_lane[1] ? lane_new_page[1] : lane_new_page[0];
          chain_d.fill = FillW'(1);
          chain_d.first_tick = item_tick;
          chain_d.pages = chain_q[link].pages + 1'b1;
          chain_d.hits = chain_q[link].hits + 1'b1;
        end else begin
          chain_d.fill = chain_q[link].fill + 1'b1;
          chain_d.hits = chain_q[link].hits + 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chain_q[link] <= '0;
      end else if (finalize || (|placed_lane)) begin
        chain_q[link] <= chain_d;
      end
    end

    always_ff @(posedge clk) begin
      if (|placed_lane) begin
        words_q[link][word_index] <= word;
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
    if (walk_flush) begin
      slot_trunc_d[walk_slot_q] = 1'b0;
    end
    if (trunc_report_valid_q) begin
      trunc_unreported_d[trunc_report_slot_q] = 1'b0;
    end
  end

  // Report one truncated slot per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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

  // Report chains as their descriptors leave
  assign wr_fire = pa_bm_wr_valid && bm_pa_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_report_valid_q <= 1'b0;
      chain_report_slot_q  <= '0;
      chain_report_link_q  <= '0;
    end else begin
      chain_report_valid_q <= wr_fire && pa_bm_wr.kind == WR_CHAIN;
      if (wr_fire && pa_bm_wr.kind == WR_CHAIN) begin
        chain_report_slot_q <= pa_bm_wr.slot;
        chain_report_link_q <= pa_bm_wr.link;
      end
    end
  end

  assign pa_st_chain_valid = chain_report_valid_q;
  assign pa_st_chain_slot  = chain_report_slot_q;
  assign pa_st_chain_link  = chain_report_link_q;

  // Report hit outcomes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
