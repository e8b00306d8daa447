// Formatter lane checker

module bw_formatter_sva
  import bw_pkg::*;
  import bw_formatter_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic us_fmt_start_valid,
    input rec_t us_fmt_rec,
    input logic fmt_us_idle,
    input logic bm_fmt_final_valid,
    input chain_final_t bm_fmt_final,
    input logic st_fmt_done_valid,
    input slice_done_t st_fmt_done,
    input logic block_start,
    input link_t block_link,
    input logic trailer_start,
    input logic pair_move,
    input logic pair_has_chain,
    input logic pair_drop,
    input link_mask_t pairs_known,
    input logic fmt_bm_req_valid,
    input rd_req_t fmt_bm_req,
    input logic bm_fmt_req_ready,
    input logic bm_fmt_rsp_valid,
    input rd_kind_e bm_fmt_rsp_kind,
    input logic fmt_us_tvalid,
    input logic [BeatW-1:0] fmt_us_tdata,
    input logic fmt_us_tlast,
    input logic us_fmt_tready,
    input logic fmt_st_done_valid,
    input logic [2:0] chain_reserved_q,
    input logic page_issue,
    input logic walk_offer_valid,
    input logic walk_offer_oldest,
    input logic tag_push,
    input logic tag_valid,
    input logic tag_in_ready,
    input logic [3:0] tag_count,
    input page_tag_t rsp_tag,
    input logic [WalkChases-1:0] chase_busy_q,
    input logic [WalkChases-1:0] chase_ready_q,
    input chase_t chase_head_q,
    input logic [WalkChases-1:0] head_onehot_q,
    input logic [WalkChases-1:0] next_onehot_q,
    input chase_t chase_tail_q,
    input logic chase_alloc,
    input logic chase_retire,
    input chase_t issue_chase,
    input logic chase_bypass,
    input logic rsp_chain_last,
    input logic [WalkChases-1:0] chase_parked,
    input logic [3:0] store_reserved_q,
    input logic [7:0] store_free_q,
    input logic [2:0] rsp_slot,
    input logic skip_valid_q,
    input chase_t skip_chase_q,
    input logic [WalkChases-1:0] skip_onehot_q,
    input logic skip_page,
    input logic skip_chain_last_q,
    input logic skip_keep_any_q,
    input logic walk_is_event,
    input logic [WalkChases-1:0][3:0] list_count,
    input logic drain,
    input logic drain_chain_last,
    input logic walk_page_valid,
    input page_data_t walk_page_data,
    input page_info_t walk_page_info,
    input logic walk_page_pop,
    input logic chain_buf_in_ready,
    input logic [2:0] pair_buf_count,
    input logic event_pair_push,
    input logic event_pair_in_ready,
    input logic keep_valid,
    input logic pack_valid,
    input logic event_page_wanted,
    input logic event_page_spent,
    input logic emit_page_pop,
    input logic [2:0] chain_buf_count,
    input logic [4:0] block_buf_count,
    input logic block_valid_q,
    input logic block_room_q,
    input logic [ChainHitsW-1:0] block_hits,
    input logic block_has_pages
);

  localparam int unsigned StoreDepth = 8;
  localparam int unsigned HeadReserve = 2;
  localparam int unsigned NextLead = 2;
  localparam int unsigned ChainBufDepth = 4;
  localparam int unsigned BlockBufDepth = 16;

  logic [7:0] reads_in_flight_q;
  logic req_fire;
  logic [3:0] stored_pages;
  logic [3:0] slots_taken;
  logic [WalkChases-1:0] chase_in_flight_q;
  chase_t next_chase;
  logic next_reading;
  logic [3:0] next_pages;
  logic [7:0] chase_order_q[WalkChases];
  logic [7:0] alloc_order_q;
  logic [7:0] drain_order_q;

  assign req_fire = fmt_bm_req_valid && bm_fmt_req_ready;

  // Follow the record from the ports: its slot, the chains known final and those read
  logic record_start;
  logic record_final;
  logic record_done;
  logic record_chain_read;
  logic slice_busy_q;
  logic early_q;
  logic done_q;
  logic truncated_q;
  slot_t slot_q;
  link_mask_t known_q;
  link_mask_t read_q;
  link_mask_t blocks_q;

  assign record_start = us_fmt_start_valid && fmt_us_idle;
  assign record_final = bm_fmt_final_valid && (record_start ?
      us_fmt_rec.early && !us_fmt_rec.is_event && bm_fmt_final.slot == us_fmt_rec.slot :
      slice_busy_q && early_q && !done_q && bm_fmt_final.slot == slot_q);
  assign record_done = st_fmt_done_valid && slice_busy_q && early_q && !done_q &&
      st_fmt_done.slot == slot_q;
  assign record_chain_read = req_fire && fmt_bm_req.kind == RD_CHAIN && slice_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_busy_q <= 1'b0;
      early_q <= 1'b0;
      done_q <= 1'b0;
      truncated_q <= 1'b0;
      slot_q <= '0;
      known_q <= '0;
      read_q <= '0;
      blocks_q <= '0;
    end else if (record_start) begin
      slice_busy_q <= !us_fmt_rec.is_event;
      early_q <= us_fmt_rec.early;
      done_q <= 1'b0;
      truncated_q <= us_fmt_rec.flags.truncated;
      slot_q <= us_fmt_rec.slot;
      known_q <= us_fmt_rec.chain_mask |
          (record_final ? link_mask_t'(1) << bm_fmt_final.link : link_mask_t'(0));
      read_q <= '0;
      blocks_q <= '0;
    end else begin
      if (fmt_us_tvalid && us_fmt_tready && fmt_us_tlast) begin
        slice_busy_q <= 1'b0;
      end
      if (record_final) begin
        known_q[bm_fmt_final.link] <= 1'b1;
      end
      if (record_done) begin
        done_q <= 1'b1;
        truncated_q <= truncated_q || st_fmt_done.flags.truncated;
        known_q <= known_q | st_fmt_done.chain_mask;
      end
      if (record_chain_read) begin
        read_q[fmt_bm_req.link] <= 1'b1;
      end
      if (block_start && slice_busy_q) begin
        blocks_q[block_link] <= 1'b1;
      end
    end
  end

  // A slice record reads a chain only once it is final, and reads it once
  a_chain_read_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_chain_read |-> known_q[fmt_bm_req.link] && !read_q[fmt_bm_req.link])
  else bw_sva_pkg::fail($sformatf("%m"));

  a_block_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_start && slice_busy_q |-> !blocks_q[block_link] && read_q[block_link])
  else bw_sva_pkg::fail($sformatf("%m"));

  // The trailer of an early record waits for the done event
  a_trailer_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      trailer_start && slice_busy_q && early_q |-> done_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  // No block starts once the slice is known to be truncated
  a_no_block_after_truncation :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_move && pair_has_chain && slice_busy_q && (truncated_q || record_done &&
      st_fmt_done.flags.truncated) |-> pair_drop)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The lane knows exactly the chains its ports reported final, the one in the handover cycle
  // included. A missed report would only delay its block until the done event.
  a_known_chains :
  assert property (@(posedge clk) disable iff (!rst_n) slice_busy_q |-> pairs_known == known_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The done event names no chain that was not reported final
  a_done_chains_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_done |-> (st_fmt_done.chain_mask & ~known_q) == '0)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Count the pages each chase holds in the store, and the slots in use
  always_comb begin
    stored_pages = '0;
    for (int chase = 0; chase < WalkChases; chase++) begin
      stored_pages = stored_pages + list_count[chase];
    end
    slots_taken = 4'(StoreDepth - $countones(store_free_q));
  end

  // Mark the chases with a page read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chase_in_flight_q <= '0;
    end else begin
      if (bm_fmt_rsp_valid && bm_fmt_rsp_kind == RD_PAGE) begin
        chase_in_flight_q[rsp_tag.chase] <= 1'b0;
      end
      if (page_issue) begin
        chase_in_flight_q[issue_chase] <= 1'b1;
      end
    end
  end

  // Number chains as they get a chase, and as their last page leaves the store
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_order_q <= '0;
      drain_order_q <= '0;
      for (int chase = 0; chase < WalkChases; chase++) begin
        chase_order_q[chase] <= '0;
      end
    end else begin
      if (chase_alloc) begin
        chase_order_q[chase_tail_q] <= alloc_order_q;
        alloc_order_q <= alloc_order_q + 1'b1;
      end
      if (chase_retire) begin
        drain_order_q <= drain_order_q + 1'b1;
      end
    end
  end

  // Count reads between request and response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_in_flight_q <= '0;
    end else if (req_fire != bm_fmt_rsp_valid) begin
      reads_in_flight_q <= req_fire ? reads_in_flight_q + 1'b1 : reads_in_flight_q - 1'b1;
    end
  end

  // Read requests
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fmt_bm_req_valid && !bm_fmt_req_ready |=> fmt_bm_req_valid && $stable(
      fmt_bm_req
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bm_fmt_rsp_valid |-> reads_in_flight_q != '0)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Page store
  a_page_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      bm_fmt_rsp_valid && bm_fmt_rsp_kind == RD_PAGE |-> store_free_q[rsp_slot])
  else bw_sva_pkg::fail($sformatf("%m"));

  a_store_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_reserved_q <= 4'(StoreDepth) && slots_taken <= store_reserved_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_store_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      slots_taken == stored_pages + 4'(skip_valid_q))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_store_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_reserved_q == stored_pages + 4'(skip_valid_q) + 4'(tag_count) + 4'(tag_push))
  else bw_sva_pkg::fail($sformatf("%m"));

  // A later chain only reads while it holds no page, and within the slots left to the oldest
  a_later_chain_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_issue && issue_chase != chase_head_q |->
      !chase_parked[issue_chase] && store_reserved_q < 4'(StoreDepth - HeadReserve))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Pages of the next chain, stored, in the skip stage or in flight
  assign next_chase = chase_head_q + 1'b1;
  assign next_reading = chase_busy_q[next_chase] &&
      (chase_ready_q[next_chase] || chase_in_flight_q[next_chase]);
  assign next_pages = list_count[next_chase] + 4'(chase_in_flight_q[next_chase]) +
      4'(skip_valid_q && skip_chase_q == next_chase);

  // A later chain leaves the next chain room for two pages while it still reads
  a_next_chain_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_issue && issue_chase != chase_head_q && issue_chase != next_chase && next_reading &&
      next_pages < 4'(NextLead) |->
      store_reserved_q + 4'(NextLead) - next_pages < 4'(StoreDepth - HeadReserve))
  else bw_sva_pkg::fail($sformatf("%m"));

  // One-hot copies of the oldest and next chase
  a_chase_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_onehot_q == WalkChases'(1) << chase_head_q &&
      next_onehot_q == WalkChases'(1) << chase_t'(chase_head_q + 1'b1))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The oldest-chain flag of a page read comes only with the read
  a_oldest_offered :
  assert property (@(posedge clk) disable iff (!rst_n) walk_offer_oldest |-> walk_offer_valid)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_skip_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_onehot_q == (skip_valid_q ? WalkChases'(1) << skip_chase_q : '0))
  else bw_sva_pkg::fail($sformatf("%m"));

  // One page read in flight per chase, and only for a chase in use
  a_chase_one_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_issue |-> chase_busy_q[issue_chase] && (chase_bypass ?
      issue_chase == chase_head_q && chase_in_flight_q[issue_chase] &&
      rsp_tag.chase == issue_chase && bm_fmt_rsp_valid && bm_fmt_rsp_kind == RD_PAGE :
      chase_ready_q[issue_chase] && !chase_in_flight_q[issue_chase]))
  else bw_sva_pkg::fail($sformatf("%m"));

  // A bypassed read always follows a page that has a next page to read
  a_bypass_reads_on :
  assert property (@(posedge clk) disable iff (!rst_n) chase_bypass |-> !rsp_chain_last)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_chase_rsp_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      bm_fmt_rsp_valid && bm_fmt_rsp_kind == RD_PAGE |->
      chase_busy_q[rsp_tag.chase] && chase_in_flight_q[rsp_tag.chase])
  else bw_sva_pkg::fail($sformatf("%m"));

  a_chase_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) chase_alloc |-> !chase_busy_q[chase_tail_q])
  else bw_sva_pkg::fail($sformatf("%m"));

  // Exactly the event pages that keep no hit and are not the last of their walk are dropped
  a_skip_event_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_page == (skip_valid_q && walk_is_event && !skip_chain_last_q && !skip_keep_any_q))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Pages leave in chain order, the oldest chain's pages first
  a_drain_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain |-> chase_busy_q[chase_head_q] && chase_order_q[chase_head_q] == drain_order_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_retire_last_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      chase_retire |-> drain && drain_chain_last && list_count[chase_head_q] == 4'd1 &&
      !chase_ready_q[chase_head_q] && !chase_in_flight_q[chase_head_q] &&
      !(skip_valid_q && skip_chase_q == chase_head_q && !skip_page))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Page handshake to the filter
  a_walk_page_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_page_valid && !walk_page_pop |=>
      walk_page_valid && $stable(
      walk_page_data
  ) && $stable(
      walk_page_info
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_walk_page_pop :
  assert property (@(posedge clk) disable iff (!rst_n) walk_page_pop |-> walk_page_valid)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_chain_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) chain_reserved_q <= 3'(ChainBufDepth))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_chain_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      bm_fmt_rsp_valid && bm_fmt_rsp_kind == RD_CHAIN |-> chain_buf_in_ready)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_chain_count :
  assert property (@(posedge clk) disable iff (!rst_n) chain_buf_count <= chain_reserved_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_pair_count :
  assert property (@(posedge clk) disable iff (!rst_n) pair_buf_count == chain_reserved_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_event_pair_room :
  assert property (@(posedge clk) disable iff (!rst_n) event_pair_push |-> event_pair_in_ready)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_block_count :
  assert property (@(posedge clk) disable iff (!rst_n) block_buf_count <= 5'(BlockBufDepth))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_block_valid :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid_q == (block_buf_count != '0))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_block_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_room_q == (block_buf_count != 5'(BlockBufDepth)))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_block_has_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_valid_q |-> block_has_pages == (block_hits != '0))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> tag_in_ready)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_tag_per_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      bm_fmt_rsp_valid && bm_fmt_rsp_kind == RD_PAGE |-> tag_valid)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_idle_no_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      fmt_us_idle |-> !fmt_bm_req_valid && reads_in_flight_q == '0)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_idle_no_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
      fmt_us_idle |-> !keep_valid && !pack_valid && !walk_page_valid && stored_pages == '0 &&
      store_reserved_q == '0 && chase_busy_q == '0 && !pair_move)
  else bw_sva_pkg::fail($sformatf("%m"));

  // A filtered page with nothing left to send never holds the lane for a second cycle
  a_spent_page_pops :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_page_wanted && pack_valid && event_page_spent |-> emit_page_pop)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Beats to the scheduler
  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fmt_us_tvalid && !us_fmt_tready |=>
      fmt_us_tvalid && $stable(
      fmt_us_tdata
  ) && $stable(
      fmt_us_tlast
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_idle_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_us_idle |-> !fmt_us_tvalid)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Skip the first edge of a reset, which a random start reaches before any asynchronous clear
  a_no_beat_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !fmt_us_tvalid)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Records
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) us_fmt_start_valid |-> fmt_us_idle)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_st_done_valid |-> $past(
      fmt_us_tvalid && us_fmt_tready && fmt_us_tlast
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_idle_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      fmt_us_tvalid && us_fmt_tready && fmt_us_tlast |=> fmt_us_idle)
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_formatter bw_formatter_sva u_formatter_sva (
    .clk(clk),
    .rst_n(local_rst_n),
    .us_fmt_start_valid(us_fmt_start_valid),
    .us_fmt_rec(us_fmt_rec),
    .fmt_us_idle(fmt_us_idle),
    .bm_fmt_final_valid(bm_fmt_final_valid),
    .bm_fmt_final(bm_fmt_final),
    .st_fmt_done_valid(st_fmt_done_valid),
    .st_fmt_done(st_fmt_done),
    .block_start(u_emit.blk_fire && u_emit.blk_start),
    .block_link(u_emit.walk_emit_block.link),
    .trailer_start(u_emit.trailer_fire),
    .pair_has_chain(pairs_fmt_pair.has_chain),
    .pair_drop(pairs_fmt_pair.drop),
    .pairs_known(u_pairs.slice_known_q),
    .fmt_bm_req_valid(fmt_bm_req_valid),
    .fmt_bm_req(fmt_bm_req),
    .bm_fmt_req_ready(bm_fmt_req_ready),
    .bm_fmt_rsp_valid(bm_fmt_rsp_valid),
    .bm_fmt_rsp_kind(bm_fmt_rsp.kind),
    .fmt_us_tvalid(fmt_us_tvalid),
    .fmt_us_tdata(fmt_us_tdata),
    .fmt_us_tlast(fmt_us_tlast),
    .us_fmt_tready(us_fmt_tready),
    .fmt_st_done_valid(fmt_st_done_valid),
    .chain_reserved_q(chain_reserved_q),
    .page_issue(page_issue),
    .walk_offer_valid(walk_fmt_page_valid),
    .walk_offer_oldest(walk_fmt_page_oldest),
    .tag_push(u_walk.tag_push_q),
    .tag_valid(u_walk.tag_valid),
    .tag_in_ready(u_walk.tag_in_ready),
    .tag_count(u_walk.tag_count),
    .rsp_tag(u_walk.rsp_tag),
    .chase_busy_q(u_walk.chase_busy_q),
    .chase_ready_q(u_walk.chase_ready_q),
    .chase_head_q(u_walk.chase_head_q),
    .head_onehot_q(u_walk.head_onehot_q),
    .next_onehot_q(u_walk.next_onehot_q),
    .chase_tail_q(u_walk.chase_tail_q),
    .chase_alloc(u_walk.chase_alloc),
    .chase_retire(u_walk.chase_retire),
    .issue_chase(u_walk.issue_chase),
    .chase_bypass(u_walk.chase_bypass),
    .rsp_chain_last(u_walk.rsp_info.chain_last),
    .chase_parked(u_walk.chase_parked),
    .store_reserved_q(u_walk.store_reserved_q),
    .store_free_q(u_walk.store_free_q),
    .rsp_slot(u_walk.rsp_slot),
    .skip_valid_q(u_walk.skip_valid_q),
    .skip_chase_q(u_walk.skip_chase_q),
    .skip_onehot_q(u_walk.skip_onehot_q),
    .skip_page(u_walk.skip_page),
    .skip_chain_last_q(u_walk.skip_chain_last_q),
    .skip_keep_any_q(u_walk.skip_keep_any_q),
    .walk_is_event(u_walk.fmt_walk_is_event),
    .list_count({
      u_walk.list_count_q[7],
      u_walk.list_count_q[6],
      u_walk.list_count_q[5],
      u_walk.list_count_q[4],
      u_walk.list_count_q[3],
      u_walk.list_count_q[2],
      u_walk.list_count_q[1],
      u_walk.list_count_q[0]
    }),
    .drain(u_walk.drain),
    .drain_chain_last(u_walk.drain_info.chain_last),
    .walk_page_valid(walk_filter_page_valid),
    .walk_page_data(walk_filter_page_data),
    .walk_page_info(walk_filter_page_info),
    .walk_page_pop(filter_walk_page_pop),
    .chain_buf_in_ready(u_walk.chain_buf_in_ready),
    .pair_buf_count(u_walk.pair_buf_count),
    .pair_move(pair_move),
    .event_pair_push(u_pairs.bound_valid_q),
    .event_pair_in_ready(u_pairs.pair_buf_in_ready),
    .keep_valid(u_filter.keep_valid_q),
    .pack_valid(u_filter.pack_valid_q),
    .event_page_wanted(u_emit.event_blocks && u_emit.ev_wants_page),
    .event_page_spent(u_filter.filter_emit_page_kept == u_emit.ev_read_q),
    .emit_page_pop(emit_fmt_page_pop),
    .chain_buf_count(u_walk.chain_buf_count),
    .block_buf_count(u_walk.block_buf_count),
    .block_valid_q(u_walk.block_valid_q),
    .block_room_q(u_walk.block_room_q),
    .block_hits(u_emit.walk_emit_block.hits),
    .block_has_pages(u_emit.walk_emit_block.has_pages)
);
