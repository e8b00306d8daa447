// Slice formatter lane

module bw_formatter
  import bw_pkg::*;
(

    input logic clk,
    input logic rst_n,

    // Record from the scheduler
    input  logic us_fmt_start_valid,
    input  rec_t us_fmt_rec,
    output logic fmt_us_idle,

    // Buffer reads
    output logic fmt_bm_req_valid,
    output rd_req_t fmt_bm_req,
    input logic bm_fmt_req_ready,
    input logic bm_fmt_rsp_valid,
    input rd_rsp_t bm_fmt_rsp,

    // Beats to the uplink
    output logic fmt_us_tvalid,
    output logic [BeatW-1:0] fmt_us_tdata,
    output logic fmt_us_tlast,
    input logic us_fmt_tready,

    // Completion
    output logic fmt_st_done_valid,
    output lane_done_t fmt_st_done,
    output logic fmt_mon_trunc_valid,
    output trunc_count_t fmt_mon_trunc
);

  localparam int unsigned ItemW = 32;
  localparam int unsigned PageBufDepth = 4;
  localparam int unsigned PageBufPtrW = 2;
  localparam int unsigned BufCountW = 3;
  localparam int unsigned ChainBufDepth = 4;
  localparam int unsigned BlockBufDepth = 2;
  localparam int unsigned PairW = 3;
  localparam int unsigned HeaderBeatW = 2;
  localparam int unsigned BlockCountW = 8;
  localparam logic [ItemW-1:0] PadItem = {RecCodePad, 28'h000_0000};
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;

  typedef enum logic [2:0] {
    EMIT_IDLE,
    EMIT_HEADER,
    EMIT_BLOCKS,
    EMIT_LAST,
    EMIT_DRAIN
  } emit_state_e;

  typedef enum logic [1:0] {
    WALK_NEXT_CHAIN,
    WALK_ISSUE,
    WALK_CHASE
  } walk_state_e;

  // Chain descriptor as returned, with its ECC verdict
  typedef struct packed {
    logic desc_bad;
    chain_desc_t chain;
  } chain_entry_t;

  // One block for the beat generator
  typedef struct packed {
    link_t link;
    logic [ChainHitsW-1:0] hits;
    logic desc_bad;
  } block_job_t;

  // Page buffer side information
  typedef struct packed {
    logic data_bad;
    logic desc_bad;
    logic chain_end;
  } page_info_t;

  // Beat on its way to the CRC stage
  typedef struct packed {
    logic [BeatW-1:0] data;
    logic first;
    logic last;
  } beat_t;

  // Record state
  logic busy_q;
  rec_t rec_q;
  link_mask_t rec_poison_q;
  logic rec_ecc_bad_q;
  logic [31:0] rec_hit_items_q;
  logic [BlockCountW-1:0] rec_blocks_q;
  rec_flags_t rec_flags_final;
  logic record_start;
  logic record_end;

  // Read requests
  logic req_slot_free;
  logic page_issue;
  logic chain_issue;
  link_mask_t chain_req_mask_q;
  link_t chain_req_link;
  logic [BufCountW-1:0] page_reserved_q;
  logic [BufCountW-1:0] chain_reserved_q;

  // Responses
  logic rsp_page;
  logic rsp_chain;
  logic chase_tag_valid;
  logic [0:0] chase_tag;
  logic chase_tag_in_ready;
  logic [BufCountW-1:0] chase_tag_count;
  logic unused_buf_status;

  // Page buffer
  page_data_t page_data_q[PageBufDepth];
  page_info_t page_info_q[PageBufDepth];
  logic [PageBufPtrW-1:0] page_wr_ptr_q;
  logic [PageBufPtrW-1:0] page_rd_ptr_q;
  logic [BufCountW-1:0] page_count_q;
  page_data_t page_head_data;
  page_info_t page_head_info;
  page_info_t rsp_page_info;
  logic page_pop;

  // Chain descriptor buffer
  chain_entry_t chain_buf_in;
  chain_entry_t chain_buf_out;
  logic chain_buf_valid;
  logic chain_buf_pop;
  logic chain_buf_in_ready;
  logic [BufCountW-1:0] chain_buf_count;

  // Chain walker
  walk_state_e walk_state_q;
  page_t walk_page_q;
  page_count_t walk_pages_left_q;
  link_t walk_link_q;
  link_mask_t walk_pop_mask_q;
  link_t walk_pop_link;
  logic walk_take_chain;
  logic walk_chase_hit;
  logic walk_wants_page;
  page_t walk_next_page;
  walk_state_e walk_after_issue;
  logic walk_chain_bad;
  logic [ChainHitsW-1:0] walk_chain_hits;
  page_count_t walk_chain_pages;

  // Block jobs
  block_job_t block_buf_in;
  block_job_t block_buf_out;
  logic block_buf_push;
  logic block_buf_in_ready;
  logic block_buf_valid;
  logic block_buf_pop;
  logic [1:0] block_buf_count;

  // Beat generator
  emit_state_e emit_state_q;
  logic [HeaderBeatW-1:0] emit_header_beat_q;
  logic blk_active_q;
  logic [ItemW-1:0] blk_carry_q;
  logic [ChainHitsW-1:0] blk_remaining_q;
  logic [PairW-1:0] blk_pair_q;
  logic blk_fill_q;
  link_t blk_link_q;
  logic blk_start;
  logic [ItemW-1:0] blk_carry;
  logic [ChainHitsW-1:0] blk_remaining;
  logic [PairW-1:0] blk_pair;
  logic blk_fill;
  link_t blk_link;
  logic blk_needs_page;
  logic blk_continues;
  logic [ItemW-1:0] blk_page_even;
  logic [ItemW-1:0] blk_page_odd;
  logic [ItemW-1:0] blk_high_item;
  logic [ChainHitsW-1:0] blk_remaining_next;
  logic blk_fire;
  logic blk_all_done;
  logic header_fire;
  logic trailer_fire;
  logic last_fire;
  logic [BeatW-1:0] header_beat;
  logic [ItemW-1:0] ctrl_item;
  logic [2**LinkW-1:0] dead_mask_padded;

  // Output pipeline
  beat_t beat_s1_in;
  logic beat_s1_load;
  logic beat_valid_s1;
  beat_t beat_s1;
  logic s1_ready;
  logic s2_load;
  logic s1_to_s2;
  logic beat_valid_s2;
  logic [BeatW-1:0] beat_data_s2;
  logic beat_last_s2;
  logic [31:0] crc_q;
  logic [31:0] crc_beat_in;
  logic [31:0] crc_after_beat;
  logic [31:0] crc_after_t2;

  // Lowest set bit of a link mask
  function automatic link_t lowest_link(input link_mask_t mask);
    link_t index;
    index = '0;
    for (int link = NumLinks - 1; link >= 0; link--) begin
      if (mask[link]) begin
        index = link_t'(link);
      end
    end
    return index;
  endfunction

  // Accept a record
  assign record_start = us_fmt_start_valid && !busy_q;
  assign record_end   = beat_valid_s2 && us_fmt_tready && beat_last_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (record_start || record_end) begin
      busy_q <= record_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_q <= '0;
    end else if (record_start) begin
      rec_q <= us_fmt_rec;
    end
  end

  assign fmt_us_idle = !busy_q;

  // Choose the next read
  assign req_slot_free = !fmt_bm_req_valid || bm_fmt_req_ready;
  assign page_issue = walk_wants_page && req_slot_free &&
      page_reserved_q != BufCountW'(PageBufDepth);
  assign chain_issue = !page_issue && busy_q && chain_req_mask_q != '0 && req_slot_free &&
      chain_reserved_q != BufCountW'(ChainBufDepth);
  assign chain_req_link = lowest_link(chain_req_mask_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_bm_req_valid <= 1'b0;
    end else if (req_slot_free) begin
      fmt_bm_req_valid <= page_issue || chain_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (page_issue) begin
      fmt_bm_req.kind <= RD_PAGE;
      fmt_bm_req.slot <= rec_q.slot;
      fmt_bm_req.link <= walk_link_q;
      fmt_bm_req.page <= walk_next_page;
    end else if (chain_issue) begin
      fmt_bm_req.kind <= RD_CHAIN;
      fmt_bm_req.slot <= rec_q.slot;
      fmt_bm_req.link <= chain_req_link;
      fmt_bm_req.page <= '0;
    end
  end

  // Request chain descriptors in ascending link order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_req_mask_q <= '0;
    end else if (record_start) begin
      chain_req_mask_q <= us_fmt_rec.chain_mask;
    end else if (chain_issue) begin
      chain_req_mask_q[chain_req_link] <= 1'b0;
    end
  end

  // Reserve buffer space for every read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_reserved_q <= '0;
    end else if (page_issue != page_pop) begin
      page_reserved_q <= page_issue ? page_reserved_q + 1'b1 : page_reserved_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_reserved_q <= '0;
    end else if (chain_issue != chain_buf_pop) begin
      chain_reserved_q <= chain_issue ? chain_reserved_q + 1'b1 : chain_reserved_q - 1'b1;
    end
  end

  // Sort responses
  assign rsp_page  = bm_fmt_rsp_valid && bm_fmt_rsp.kind == RD_PAGE;
  assign rsp_chain = bm_fmt_rsp_valid && bm_fmt_rsp.kind == RD_CHAIN;

  // Mark the page reads whose next pointer the walker waits for
  bw_fifo #(
      .WIDTH(1),
      .DEPTH(PageBufDepth)
  ) u_chase_tags (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(page_issue),
      .in_ready(chase_tag_in_ready),
      .in_data(walk_pages_left_q != page_count_t'(1)),
      .out_valid(chase_tag_valid),
      .out_ready(rsp_page),
      .out_data(chase_tag),
      .count(chase_tag_count)
  );

  // The reservation counters already guarantee room in every buffer
  assign unused_buf_status = ^{
    chase_tag_valid,
    chase_tag_in_ready,
    chase_tag_count,
    chain_buf_in_ready,
    chain_buf_count,
    block_buf_count
  };

  // Page buffer
  assign rsp_page_info.data_bad = |bm_fmt_rsp.data_uncorrectable;
  assign rsp_page_info.desc_bad = bm_fmt_rsp.desc_uncorrectable;
  assign rsp_page_info.chain_end = bm_fmt_rsp.desc_uncorrectable || !bm_fmt_rsp.desc.next_valid;

  always_ff @(posedge clk) begin
    if (rsp_page) begin
      page_data_q[page_wr_ptr_q] <= bm_fmt_rsp.data;
      page_info_q[page_wr_ptr_q] <= rsp_page_info;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_wr_ptr_q <= '0;
    end else if (rsp_page) begin
      page_wr_ptr_q <= page_wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_rd_ptr_q <= '0;
    end else if (page_pop) begin
      page_rd_ptr_q <= page_rd_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_count_q <= '0;
    end else if (rsp_page != page_pop) begin
      page_count_q <= rsp_page ? page_count_q + 1'b1 : page_count_q - 1'b1;
    end
  end

  assign page_head_data = page_data_q[page_rd_ptr_q];
  assign page_head_info = page_info_q[page_rd_ptr_q];

  // Chain descriptor buffer
  assign chain_buf_in.desc_bad = bm_fmt_rsp.desc_uncorrectable;
  assign chain_buf_in.chain = bm_fmt_rsp.chain;

  bw_fifo #(
      .WIDTH($bits(chain_entry_t)),
      .DEPTH(ChainBufDepth)
  ) u_chain_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_chain),
      .in_ready(chain_buf_in_ready),
      .in_data(chain_buf_in),
      .out_valid(chain_buf_valid),
      .out_ready(chain_buf_pop),
      .out_data(chain_buf_out),
      .count(chain_buf_count)
  );

  // Take the next chain descriptor
  assign walk_pop_link = lowest_link(walk_pop_mask_q);
  assign walk_take_chain = walk_state_q == WALK_NEXT_CHAIN && chain_buf_valid &&
      (rec_q.flags.truncated || block_buf_in_ready);
  assign chain_buf_pop = walk_take_chain;
  assign walk_chain_bad = chain_buf_out.desc_bad;
  assign walk_chain_hits = walk_chain_bad ? '0 : chain_buf_out.chain.hits;

  // Pages follow from the hit count, every page but the last being full
  assign walk_chain_pages = page_count_t'((17'(walk_chain_hits) + 17'd15) >> 4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_pop_mask_q <= '0;
    end else if (record_start) begin
      walk_pop_mask_q <= us_fmt_rec.chain_mask;
    end else if (walk_take_chain) begin
      walk_pop_mask_q[walk_pop_link] <= 1'b0;
    end
  end

  // Walk one chain at a time, issuing the next read straight from the response when possible
  assign walk_chase_hit = walk_state_q == WALK_CHASE && rsp_page && chase_tag[0];
  assign walk_wants_page = walk_state_q == WALK_ISSUE ||
      (walk_chase_hit && !rsp_page_info.chain_end);
  assign walk_next_page = (walk_state_q == WALK_ISSUE) ? walk_page_q : bm_fmt_rsp.desc.next_page;
  assign walk_after_issue = (walk_pages_left_q == page_count_t'(1)) ? WALK_NEXT_CHAIN : WALK_CHASE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= WALK_NEXT_CHAIN;
    end else begin
      unique case (walk_state_q)
        WALK_NEXT_CHAIN: begin
          if (walk_take_chain && !rec_q.flags.truncated && walk_chain_hits != '0) begin
            walk_state_q <= WALK_ISSUE;
          end
        end
        WALK_ISSUE: begin
          if (page_issue) begin
            walk_state_q <= walk_after_issue;
          end
        end
        WALK_CHASE: begin
          if (walk_chase_hit) begin
            if (rsp_page_info.chain_end) begin
              walk_state_q <= WALK_NEXT_CHAIN;
            end else if (page_issue) begin
              walk_state_q <= walk_after_issue;
            end else begin
              walk_state_q <= WALK_ISSUE;
            end
          end
        end
        default: walk_state_q <= WALK_NEXT_CHAIN;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_page_q <= '0;
      walk_pages_left_q <= '0;
      walk_link_q <= '0;
    end else if (walk_take_chain) begin
      walk_page_q <= chain_buf_out.chain.head;
      walk_pages_left_q <= walk_chain_pages;
      walk_link_q <= walk_pop_link;
    end else begin
      if (page_issue) begin
        walk_pages_left_q <= walk_pages_left_q - 1'b1;
      end
      if (walk_chase_hit) begin
        walk_page_q <= bm_fmt_rsp.desc.next_page;
      end
    end
  end

  // Queue one block per chain
  assign block_buf_push = walk_take_chain && !rec_q.flags.truncated;
  assign block_buf_in.link = walk_pop_link;
  assign block_buf_in.hits = walk_chain_hits;
  assign block_buf_in.desc_bad = walk_chain_bad;

  bw_fifo #(
      .WIDTH($bits(block_job_t)),
      .DEPTH(BlockBufDepth)
  ) u_block_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(block_buf_push),
      .in_ready(block_buf_in_ready),
      .in_data(block_buf_in),
      .out_valid(block_buf_valid),
      .out_ready(block_buf_pop),
      .out_data(block_buf_out),
      .count(block_buf_count)
  );

  // Report hits discarded with a truncated slice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_mon_trunc_valid <= 1'b0;
    end else begin
      fmt_mon_trunc_valid <= walk_take_chain && rec_q.flags.truncated;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_take_chain) begin
      fmt_mon_trunc.link <= walk_pop_link;
      fmt_mon_trunc.hits <= walk_chain_hits;
    end
  end

  // Record totals
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_hit_items_q <= '0;
      rec_blocks_q <= '0;
    end else if (record_start) begin
      rec_hit_items_q <= '0;
      rec_blocks_q <= '0;
    end else if (walk_take_chain) begin
      rec_hit_items_q <= rec_hit_items_q + 32'(walk_chain_hits);
      if (!rec_q.flags.truncated) begin
        rec_blocks_q <= rec_blocks_q + 1'b1;
      end
    end
  end

  // Collect uncorrectable errors and poisoned chains
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_poison_q  <= '0;
      rec_ecc_bad_q <= 1'b0;
    end else if (record_start) begin
      rec_poison_q  <= '0;
      rec_ecc_bad_q <= 1'b0;
    end else begin
      if (walk_take_chain && walk_chain_bad) begin
        rec_poison_q[walk_pop_link] <= 1'b1;
        rec_ecc_bad_q <= 1'b1;
      end
      if (page_pop && page_head_info.desc_bad) begin
        rec_poison_q[blk_link] <= 1'b1;
      end
      if (page_pop && (page_head_info.desc_bad || page_head_info.data_bad)) begin
        rec_ecc_bad_q <= 1'b1;
      end
    end
  end

  always_comb begin
    rec_flags_final = rec_q.flags;
    rec_flags_final.ecc_uncorrectable = rec_q.flags.ecc_uncorrectable || rec_ecc_bad_q;
  end

  // Header beats
  always_comb begin
    unique case (emit_header_beat_q)
      2'd0: header_beat = {rec_q.slice_id, RecCodeHeader, 4'h0, RecFormatVersion, rec_q.epoch};
      2'd1: header_beat = {16'h0000, rec_q.start[TimeW-1:32], rec_q.start[31:0]};
      2'd2: begin
        header_beat = {
          8'h00, rec_q.link_mask, rec_q.mode, rec_q.uplinks, 7'h00, rec_q.ticks, rec_q.flags
        };
      end
      default: begin
        header_beat = {
          8'h00, rec_q.dead_mask, 8'h00, rec_q.flags.truncated ? link_mask_t'(0) : rec_q.chain_mask
        };
      end
    endcase
  end

  // Current block context, taken from the job queue on its first beat
  assign blk_start = !blk_active_q && block_buf_valid;
  assign blk_carry = blk_start ? ctrl_item : blk_carry_q;
  assign blk_remaining = blk_start ? block_buf_out.hits : blk_remaining_q;
  assign blk_pair = blk_start ? '0 : blk_pair_q;
  assign blk_fill = blk_start ? 1'b0 : blk_fill_q;
  assign blk_link = blk_start ? block_buf_out.link : blk_link_q;

  assign dead_mask_padded = {{(2 ** LinkW - NumLinks) {1'b0}}, rec_q.dead_mask};

  assign ctrl_item = {
    RecCodeLink,
    1'b0,
    block_buf_out.desc_bad,
    1'b0,
    dead_mask_padded[block_buf_out.link],
    3'b000,
    block_buf_out.link,
    block_buf_out.hits
  };

  // A beat holds the carried item and the even slot of the current pair
  assign blk_page_even = page_head_data[blk_pair*2*ItemW+:ItemW];
  assign blk_page_odd = page_head_data[(blk_pair*2+1)*ItemW+:ItemW];
  assign blk_needs_page = !blk_fill && blk_remaining != '0;
  assign blk_high_item = blk_needs_page ? blk_page_even : PadItem;
  assign blk_continues = blk_remaining > ChainHitsW'(1);
  assign blk_remaining_next = blk_continues ? blk_remaining - ChainHitsW'(2) : '0;
  assign blk_all_done = !blk_active_q && !block_buf_valid && walk_pop_mask_q == '0;

  assign blk_fire = emit_state_q == EMIT_BLOCKS && s1_ready && (blk_active_q || block_buf_valid) &&
      (!blk_needs_page || page_count_q != '0);
  assign block_buf_pop = blk_fire && blk_start;
  assign page_pop = blk_fire && blk_needs_page &&
      (blk_pair == PairW'(HitsPerPage / 2 - 1) || blk_remaining <= ChainHitsW'(2));

  assign header_fire = emit_state_q == EMIT_HEADER && s1_ready;
  assign trailer_fire = emit_state_q == EMIT_BLOCKS && s1_ready && blk_all_done;
  assign last_fire = emit_state_q == EMIT_LAST && s1_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_active_q <= 1'b0;
    end else if (blk_fire) begin
      blk_active_q <= blk_continues;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_carry_q <= '0;
      blk_remaining_q <= '0;
      blk_pair_q <= '0;
      blk_link_q <= '0;
      blk_fill_q <= 1'b0;
    end else if (blk_fire) begin
      blk_carry_q <= blk_fill ? PadItem : blk_page_odd;
      blk_remaining_q <= blk_remaining_next;
      blk_pair_q <= blk_pair + 1'b1;
      blk_link_q <= blk_link;

      // Pad the rest of a chain whose walk stopped early, so the block keeps its length
      blk_fill_q <= blk_fill || (page_pop && page_head_info.chain_end && blk_remaining_next != '0);
    end
  end

  // Step through the record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_state_q <= EMIT_IDLE;
      emit_header_beat_q <= '0;
    end else begin
      unique case (emit_state_q)
        EMIT_IDLE: begin
          if (record_start) begin
            emit_state_q <= EMIT_HEADER;
            emit_header_beat_q <= '0;
          end
        end
        EMIT_HEADER: begin
          if (header_fire) begin
            emit_header_beat_q <= emit_header_beat_q + 1'b1;
            if (emit_header_beat_q == 2'd3) begin
              emit_state_q <= EMIT_BLOCKS;
            end
          end
        end
        EMIT_BLOCKS: begin
          if (trailer_fire) begin
            emit_state_q <= EMIT_LAST;
          end
        end
        EMIT_LAST: begin
          if (last_fire) begin
            emit_state_q <= EMIT_DRAIN;
          end
        end
        EMIT_DRAIN: begin
          if (record_end) begin
            emit_state_q <= EMIT_IDLE;
          end
        end
        default: emit_state_q <= EMIT_IDLE;
      endcase
    end
  end

  // Beat generator stage
  always_comb begin
    beat_s1_in.first = 1'b0;
    beat_s1_in.last  = 1'b0;
    if (header_fire) begin
      beat_s1_in.data  = header_beat;
      beat_s1_in.first = emit_header_beat_q == '0;
    end else if (blk_fire) begin
      beat_s1_in.data = {blk_high_item, blk_carry};
    end else if (trailer_fire) begin
      beat_s1_in.data = {
        rec_hit_items_q, RecCodeTrailer, 12'h000, 8'h00, rec_flags_final
      };
    end else begin
      beat_s1_in.data = {32'h0000_0000, rec_q.epoch, 8'h00, rec_blocks_q};
      beat_s1_in.last = 1'b1;
    end
  end

  assign beat_s1_load = header_fire || blk_fire || trailer_fire || last_fire;
  assign s2_load = !beat_valid_s2 || us_fmt_tready;
  assign s1_ready = !beat_valid_s1 || s2_load;
  assign s1_to_s2 = beat_valid_s1 && s2_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else if (s1_ready) begin
      beat_valid_s1 <= beat_s1_load;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_s1_load) begin
      beat_s1 <= beat_s1_in;
    end
  end

  // CRC stage
  assign crc_beat_in = beat_s1.first ? CrcInit : crc_q;

  bw_crc32 #(
      .DATA_W(BeatW)
  ) u_crc_beat (
      .crc_in (crc_beat_in),
      .data   (beat_s1.data),
      .crc_out(crc_after_beat)
  );

  bw_crc32 #(
      .DATA_W(ItemW)
  ) u_crc_t2 (
      .crc_in (crc_q),
      .data   (beat_s1.data[ItemW-1:0]),
      .crc_out(crc_after_t2)
  );

  always_ff @(posedge clk) begin
    if (s1_to_s2) begin
      crc_q <= crc_after_beat;
    end
  end

  // Output stage, with the CRC placed in T3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s2 <= 1'b0;
    end else if (s2_load) begin
      beat_valid_s2 <= beat_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_to_s2) begin
      beat_data_s2 <= beat_s1.last ? {~crc_after_t2, beat_s1.data[ItemW-1:0]} : beat_s1.data;
      beat_last_s2 <= beat_s1.last;
    end
  end

  assign fmt_us_tvalid = beat_valid_s2;
  assign fmt_us_tdata  = beat_data_s2;
  assign fmt_us_tlast  = beat_last_s2;

  // Completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_st_done_valid <= 1'b0;
    end else begin
      fmt_st_done_valid <= record_end;
    end
  end

  always_ff @(posedge clk) begin
    if (record_end) begin
      fmt_st_done.slot <= rec_q.slot;
      fmt_st_done.poison_mask <= rec_poison_q;
      fmt_st_done.flags <= rec_flags_final;
    end
  end

endmodule
