// Slice formatter lane

module bw_formatter
  import bw_pkg::*;
  import bw_formatter_pkg::*;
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

    // Chains made final, and slices completed after an early record started
    input logic bm_fmt_final_valid,
    input chain_final_t bm_fmt_final,
    input logic st_fmt_done_valid,
    input slice_done_t st_fmt_done,

    // Slot lookup for event walks
    output slot_t fmt_st_view_slot,
    input slot_view_t st_fmt_view,

    // Beats to the uplink
    output logic fmt_us_tvalid,
    output logic [BeatW-1:0] fmt_us_tdata,
    output logic fmt_us_tlast,
    input logic us_fmt_tready,

    // Lane completion
    output logic fmt_st_done_valid,
    output lane_done_t fmt_st_done,
    output logic fmt_mon_trunc_valid,
    output trunc_count_t fmt_mon_trunc
);

  logic local_rst_n;

  // Register the core reset inside the unit
  bw_reset_stage u_reset_stage (
      .clk(clk),
      .rst_n(rst_n),
      .rst_stage_n(local_rst_n)
  );

  localparam int unsigned BufCountW = 3;
  localparam int unsigned ChainBufDepth = 4;
  localparam int unsigned BlockCountW = 8;

  localparam int unsigned ItemsLowW = ChainHitsW;

  // Record state
  logic busy_q;
  rec_t rec_q;
  logic rec_waiting_q;
  link_mask_t rec_dead_q;
  rec_flags_t rec_close_flags_q;
  link_mask_t rec_poison_q;
  logic rec_ecc_bad_q;
  logic rec_ecc_fixed_q;
  link_mask_t rec_bad_links_q;
  link_mask_t rec_fixed_links_q;
  link_mask_t rec_block_links_q;
  logic [ItemW-1:0] rec_hit_items_q;
  logic rec_hit_carry_q;
  logic [BlockCountW-1:0] rec_blocks_q;
  rec_flags_t rec_flags_final;
  logic record_start;
  logic record_end;

  // Final and done events
  logic final_at_start;
  logic final_in_record;
  logic slice_final;
  logic slice_done;

  // Chain taken, a cycle later
  logic chain_pop_q;
  link_t chain_link_q;
  logic [ChainHitsW-1:0] chain_hits_q;
  logic chain_drop_q;
  logic chain_last_q;
  logic totals_settled;

  // Read requests
  logic req_room;
  logic req_head_free;
  logic req_issue;
  rd_req_t req_issue_data;
  logic req_spare_valid_q;
  rd_req_t req_spare_q;
  logic page_issue;
  logic chain_issue;
  logic pair_move;
  logic pairs_fmt_valid;
  pair_t pairs_fmt_pair;
  logic pairs_fmt_done;
  logic [BufCountW-1:0] chain_reserved_q;

  // Read responses
  logic rsp_page;
  logic rsp_chain;
  link_t rsp_link;
  logic rsp_data_bad;

  // Pages in walk order
  logic walk_filter_page_valid;
  page_data_t walk_filter_page_data;
  page_info_t walk_filter_page_info;
  logic [HitsPerPage-1:0] walk_filter_page_keep;
  logic filter_walk_page_pop;

  // Filtered page
  logic filter_emit_page_valid;
  page_data_t filter_emit_page_data;
  page_hits_t filter_emit_page_kept;
  page_info_t filter_emit_page_info;

  // Chain walker
  logic walk_fmt_page_valid;
  link_t walk_fmt_page_link;
  page_t walk_fmt_page;
  logic walk_fmt_page_oldest;
  logic walk_fmt_chain_pop;
  link_t walk_fmt_chain_link;
  logic [ChainHitsW-1:0] walk_fmt_chain_hits;
  logic walk_fmt_chain_bad;
  logic walk_fmt_chain_corrected;
  logic walk_fmt_chain_last;
  logic walk_fmt_chain_drop;
  logic walk_emit_block_valid;
  block_job_t walk_emit_block;
  logic walk_emit_chains_taken;

  // Beat generator
  logic emit_walk_block_pop;
  logic emit_fmt_page_pop;

  // Accept a record
  assign record_start = us_fmt_start_valid && !busy_q;
  assign record_end   = fmt_us_tvalid && us_fmt_tready && fmt_us_tlast;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      busy_q <= 1'b0;
    end else if (record_start || record_end) begin
      busy_q <= record_start;
    end
  end

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      rec_q <= '0;
    end else if (record_start) begin
      rec_q <= us_fmt_rec;
    end
  end

  assign fmt_us_idle = !busy_q;

  // Take the final events of an early record's slice until its done event. A final event in the
  // cycle the record arrives is not in its chain mask, so it is matched against the arriving
  // record.
  assign final_at_start = bm_fmt_final_valid && record_start && us_fmt_rec.early &&
      !us_fmt_rec.is_event && bm_fmt_final.slot == us_fmt_rec.slot;
  assign final_in_record = bm_fmt_final_valid && rec_waiting_q && bm_fmt_final.slot == rec_q.slot;
  assign slice_final = final_at_start || final_in_record;
  assign slice_done = st_fmt_done_valid && rec_waiting_q && st_fmt_done.slot == rec_q.slot;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      rec_waiting_q <= 1'b0;
    end else if (record_start || slice_done) begin
      rec_waiting_q <= record_start && us_fmt_rec.early && !us_fmt_rec.is_event;
    end
  end

  // Keep the fields that can change until the slice is complete for the trailer. The header
  // still shows those known at the start.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      rec_dead_q <= '0;
      rec_close_flags_q <= '0;
    end else if (record_start) begin
      rec_dead_q <= us_fmt_rec.dead_mask;
      rec_close_flags_q <= us_fmt_rec.flags;
    end else if (slice_done) begin
      rec_dead_q <= st_fmt_done.dead_mask;
      rec_close_flags_q <= st_fmt_done.flags;
    end
  end

  // List the chains to read
  bw_formatter_pairs u_pairs (
      .clk                     (clk),
      .rst_n                   (local_rst_n),
      .fmt_pairs_start         (record_start),
      .fmt_pairs_rec           (us_fmt_rec),
      .fmt_pairs_final_valid   (slice_final),
      .fmt_pairs_final_link    (bm_fmt_final.link),
      .fmt_pairs_done_valid    (slice_done),
      .fmt_pairs_done_mask     (st_fmt_done.chain_mask),
      .fmt_pairs_done_truncated(st_fmt_done.flags.truncated),
      .fmt_st_view_slot        (fmt_st_view_slot),
      .st_fmt_view             (st_fmt_view),
      .pairs_fmt_valid         (pairs_fmt_valid),
      .pairs_fmt_pair          (pairs_fmt_pair),
      .fmt_pairs_pop           (pair_move),
      .pairs_fmt_done          (pairs_fmt_done)
  );

  // Choose the next read, and pass a covered slice without a chain straight to the walker. A
  // descriptor read goes ahead of the pages of later chains, because the walker reads pages
  // nearly every cycle and the chain buffer bounds how many descriptors can be ahead. A read is
  // issued while the spare request entry is empty, so the choice never waits on the buffer's
  // grant in the same cycle.
  assign req_room = !req_spare_valid_q;
  assign pair_move = busy_q && pairs_fmt_valid && chain_reserved_q != BufCountW'(ChainBufDepth) &&
      (!pairs_fmt_pair.has_chain || (req_room && !walk_fmt_page_oldest));
  assign chain_issue = pair_move && pairs_fmt_pair.has_chain;
  assign page_issue = walk_fmt_page_valid && req_room && !chain_issue;
  assign req_issue = page_issue || chain_issue;

  // Pick the request fields by the chain issue, which settles before the page issue
  always_comb begin
    req_issue_data = '0;
    if (chain_issue) begin
      req_issue_data.kind = RD_CHAIN;
      req_issue_data.slot = pairs_fmt_pair.slot;
      req_issue_data.link = pairs_fmt_pair.link;
    end else begin
      req_issue_data.kind = RD_PAGE;
      req_issue_data.slot = rec_q.slot;
      req_issue_data.link = walk_fmt_page_link;
      req_issue_data.page = walk_fmt_page;
    end
  end

  // Present the oldest request, and park a new one behind it while the buffer holds it back
  assign req_head_free = !fmt_bm_req_valid || bm_fmt_req_ready;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      fmt_bm_req_valid  <= 1'b0;
      req_spare_valid_q <= 1'b0;
    end else if (req_head_free) begin
      fmt_bm_req_valid  <= req_spare_valid_q || req_issue;
      req_spare_valid_q <= 1'b0;
    end else if (req_issue) begin
      req_spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (req_head_free) begin
      fmt_bm_req <= req_spare_valid_q ? req_spare_q : req_issue_data;
    end
  end

  // Write the spare on every issue, which finds it empty, so the buffer's late ready stays off
  // its enable
  always_ff @(posedge clk) begin
    if (req_issue) begin
      req_spare_q <= req_issue_data;
    end
  end

  // Reserve descriptor entries
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      chain_reserved_q <= '0;
    end else if (pair_move != walk_fmt_chain_pop) begin
      chain_reserved_q <= pair_move ? chain_reserved_q + 1'b1 : chain_reserved_q - 1'b1;
    end
  end

  // Sort responses
  assign rsp_page = bm_fmt_rsp_valid && bm_fmt_rsp.kind == RD_PAGE;
  assign rsp_chain = bm_fmt_rsp_valid && bm_fmt_rsp.kind == RD_CHAIN;

  assign rsp_data_bad = bm_fmt_rsp.data_uncorrectable != '0;

  // Walk chains, queue blocks
  bw_formatter_walk #(
      .ChainBufDepth(ChainBufDepth)
  ) u_walk (
      .clk                     (clk),
      .rst_n                   (local_rst_n),
      .fmt_walk_is_event       (rec_q.is_event),
      .fmt_walk_pairs_done     (pairs_fmt_done),
      .fmt_walk_pair_push      (pair_move),
      .fmt_walk_pair           (pairs_fmt_pair),
      .walk_fmt_page_valid     (walk_fmt_page_valid),
      .walk_fmt_page_link      (walk_fmt_page_link),
      .walk_fmt_page           (walk_fmt_page),
      .walk_fmt_page_oldest    (walk_fmt_page_oldest),
      .fmt_walk_page_issue     (page_issue),
      .fmt_walk_rsp_page       (rsp_page),
      .fmt_walk_rsp_chain      (rsp_chain),
      .fmt_walk_rsp            (bm_fmt_rsp),
      .walk_fmt_rsp_link       (rsp_link),
      .walk_fmt_chain_pop      (walk_fmt_chain_pop),
      .walk_fmt_chain_link     (walk_fmt_chain_link),
      .walk_fmt_chain_hits     (walk_fmt_chain_hits),
      .walk_fmt_chain_bad      (walk_fmt_chain_bad),
      .walk_fmt_chain_corrected(walk_fmt_chain_corrected),
      .walk_fmt_chain_last     (walk_fmt_chain_last),
      .walk_fmt_chain_drop     (walk_fmt_chain_drop),
      .walk_emit_block_valid   (walk_emit_block_valid),
      .walk_emit_block         (walk_emit_block),
      .emit_walk_block_pop     (emit_walk_block_pop),
      .walk_filter_page_valid  (walk_filter_page_valid),
      .walk_filter_page_data   (walk_filter_page_data),
      .walk_filter_page_info   (walk_filter_page_info),
      .walk_filter_page_keep   (walk_filter_page_keep),
      .filter_walk_page_pop    (filter_walk_page_pop),
      .walk_emit_chains_taken  (walk_emit_chains_taken)
  );

  // Filter one page a cycle
  bw_formatter_filter u_filter (
      .clk                   (clk),
      .rst_n                 (local_rst_n),
      .fmt_filter_keep_all   (!rec_q.is_event),
      .fmt_filter_page_valid (walk_filter_page_valid),
      .fmt_filter_page_data  (walk_filter_page_data),
      .fmt_filter_page_info  (walk_filter_page_info),
      .fmt_filter_page_keep  (walk_filter_page_keep),
      .filter_fmt_page_pop   (filter_walk_page_pop),
      .filter_emit_page_valid(filter_emit_page_valid),
      .filter_emit_page_data (filter_emit_page_data),
      .filter_emit_page_kept (filter_emit_page_kept),
      .filter_emit_page_info (filter_emit_page_info),
      .emit_filter_page_pop  (emit_fmt_page_pop)
  );

  // Register the chain taken
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      chain_pop_q <= 1'b0;
    end else begin
      chain_pop_q <= walk_fmt_chain_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_fmt_chain_pop) begin
      chain_link_q <= walk_fmt_chain_link;
      chain_hits_q <= walk_fmt_chain_hits;
      chain_drop_q <= walk_fmt_chain_drop;
      chain_last_q <= walk_fmt_chain_last;
    end
  end

  // Report truncated hits
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      fmt_mon_trunc_valid <= 1'b0;
    end else begin
      fmt_mon_trunc_valid <= chain_pop_q && chain_drop_q;
    end
  end

  always_ff @(posedge clk) begin
    if (chain_pop_q) begin
      fmt_mon_trunc.link <= chain_link_q;
      fmt_mon_trunc.hits <= chain_hits_q;
    end
  end

  // Record totals. The hit count adds its upper half a cycle after the lower one, and the
  // trailer waits for both. Totals and errors are cleared while the lane is idle rather than at
  // the start, because the scheduler's start arrives late in the cycle.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      rec_hit_items_q <= '0;
      rec_hit_carry_q <= 1'b0;
      rec_blocks_q <= '0;
      rec_block_links_q <= '0;
    end else if (!busy_q) begin
      rec_hit_items_q <= '0;
      rec_hit_carry_q <= 1'b0;
      rec_blocks_q <= '0;
      rec_block_links_q <= '0;
    end else begin
      rec_hit_carry_q <= 1'b0;
      if (chain_pop_q && !rec_q.is_event) begin
        {rec_hit_carry_q, rec_hit_items_q[ItemsLowW-1:0]} <=
            rec_hit_items_q[ItemsLowW-1:0] + (ItemsLowW + 1)'(chain_hits_q);
      end
      if (rec_hit_carry_q) begin
        rec_hit_items_q[ItemW-1:ItemsLowW] <= rec_hit_items_q[ItemW-1:ItemsLowW] + 1'b1;
      end
      if (chain_pop_q && !chain_drop_q) begin
        rec_block_links_q[chain_link_q] <= 1'b1;
        if (chain_last_q) begin
          rec_blocks_q <= rec_blocks_q + 1'b1;
        end
      end
    end
  end

  assign totals_settled = !chain_pop_q && !rec_hit_carry_q;

  // Collect errors and poison
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      rec_poison_q <= '0;
      rec_bad_links_q <= '0;
      rec_fixed_links_q <= '0;
      rec_ecc_bad_q <= 1'b0;
      rec_ecc_fixed_q <= 1'b0;
    end else if (!busy_q) begin
      rec_poison_q <= '0;
      rec_bad_links_q <= '0;
      rec_fixed_links_q <= '0;
      rec_ecc_bad_q <= 1'b0;
      rec_ecc_fixed_q <= 1'b0;
    end else begin
      if (walk_fmt_chain_pop && walk_fmt_chain_bad) begin
        rec_poison_q[walk_fmt_chain_link] <= 1'b1;
        rec_bad_links_q[walk_fmt_chain_link] <= 1'b1;
        rec_ecc_bad_q <= 1'b1;
      end
      if (walk_fmt_chain_pop && walk_fmt_chain_corrected) begin
        rec_fixed_links_q[walk_fmt_chain_link] <= 1'b1;
        rec_ecc_fixed_q <= 1'b1;
      end
      if (rsp_page && bm_fmt_rsp.desc_uncorrectable) begin
        rec_poison_q[rsp_link] <= 1'b1;
      end
      if (rsp_page && (bm_fmt_rsp.desc_uncorrectable || rsp_data_bad)) begin
        rec_bad_links_q[rsp_link] <= 1'b1;
        rec_ecc_bad_q <= 1'b1;
      end
      if (rsp_page && (bm_fmt_rsp.desc_corrected || bm_fmt_rsp.data_corrected)) begin
        rec_fixed_links_q[rsp_link] <= 1'b1;
        rec_ecc_fixed_q <= 1'b1;
      end
    end
  end

  always_comb begin
    rec_flags_final = rec_close_flags_q;
    rec_flags_final.ecc_uncorrectable = rec_close_flags_q.ecc_uncorrectable || rec_ecc_bad_q;
    rec_flags_final.ecc_corrected = rec_close_flags_q.ecc_corrected || rec_ecc_fixed_q;
  end

  // Build and send the beats
  bw_formatter_emit #(
      .BlockCountW(BlockCountW)
  ) u_emit (
      .clk                         (clk),
      .rst_n                       (local_rst_n),
      .fmt_emit_start              (record_start),
      .fmt_emit_end                (record_end),
      .fmt_emit_rec                (rec_q),
      .fmt_emit_flags              (rec_flags_final),
      .fmt_emit_hit_items          (rec_hit_items_q),
      .fmt_emit_blocks             (rec_blocks_q),
      .fmt_emit_uncorrectable_links(rec_bad_links_q),
      .fmt_emit_corrected_links    (rec_fixed_links_q),
      .fmt_emit_block_links        (rec_block_links_q),
      .fmt_emit_dead_links         (rec_dead_q),
      .fmt_emit_totals_settled     (totals_settled),
      .walk_emit_block_valid       (walk_emit_block_valid),
      .walk_emit_block             (walk_emit_block),
      .emit_walk_block_pop         (emit_walk_block_pop),
      .walk_emit_chains_taken      (walk_emit_chains_taken),
      .fmt_emit_page_valid         (filter_emit_page_valid),
      .fmt_emit_page_data          (filter_emit_page_data),
      .fmt_emit_page_kept          (filter_emit_page_kept),
      .fmt_emit_page_info          (filter_emit_page_info),
      .emit_fmt_page_pop           (emit_fmt_page_pop),
      .fmt_us_tvalid               (fmt_us_tvalid),
      .fmt_us_tdata                (fmt_us_tdata),
      .fmt_us_tlast                (fmt_us_tlast),
      .us_fmt_tready               (us_fmt_tready)
  );

  // Report completion
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      fmt_st_done_valid <= 1'b0;
    end else begin
      fmt_st_done_valid <= record_end;
    end
  end

  always_ff @(posedge clk) begin
    if (record_end) begin
      fmt_st_done.is_event <= rec_q.is_event;
      fmt_st_done.slot <= rec_q.slot;
      fmt_st_done.slot_count <= rec_q.slot_count;
      fmt_st_done.poison_mask <= rec_poison_q;
      fmt_st_done.flags <= rec_flags_final;
    end
  end

endmodule
