// Buffer manager checker

module bw_buffer_mgr_sva
  import bw_pkg::*;
#(
    parameter int unsigned FreeLists = 4
) (
    input logic clk,
    input logic rst_n,

    input logic  [1:0] bm_pa_page_valid,
    input page_t [1:0] bm_pa_page,
    input logic  [1:0] pa_bm_page_take,

    input logic pa_bm_wr_valid,
    input wr_req_t pa_bm_wr,
    input logic bm_pa_wr_ready,
    input logic wr_land,

    input logic bm_st_flush_valid,
    input slot_t bm_st_flush_slot,
    input logic st_bm_rel_valid,
    input release_req_t st_bm_rel,
    input logic bm_st_rel_ready,
    input logic bm_st_rel_done_valid,
    input slot_t bm_st_rel_done_slot,

    input logic bm_chain_final_valid,
    input chain_final_t bm_chain_final,
    input logic wr_chain_land,
    input slot_t wr_head_slot,
    input link_t wr_head_link,

    input logic [NumUplinks-1:0] fmt_bm_req_valid,
    input rd_req_t [NumUplinks-1:0] fmt_bm_req,
    input logic [NumUplinks-1:0] bm_fmt_req_ready,
    input logic [NumUplinks-1:0] bm_fmt_rsp_valid,
    input rd_rsp_t [NumUplinks-1:0] bm_fmt_rsp,

    input occupancy_t bm_mon_occupancy,

    // Free lists and ready queue inside the block
    input page_count_t free_fresh_left,
    input page_count_t [FreeLists-1:0] free_list_count,
    input logic [FreeLists-1:0][1:0] free_list_state,
    input logic [FreeLists-1:0] free_list_pop,
    input page_desc_t [FreeLists-1:0] free_list_rsp_desc,
    input logic free_splice_active,
    input logic [4:0] free_queue_count,
    input logic [4:0] free_chases_open,
    input page_t [FreeLists-1:0] free_list_head,
    input logic [$clog2(FreeLists)-1:0] free_splice_target,
    input logic [38:0] free_splice_desc,
    input logic [FreeLists+1:0] free_push_valid,
    input page_t [FreeLists+1:0] free_push_page,
    input logic free_restart,
    input logic [1:0] free_fresh_push,
    input logic [4:0] free_fresh_room,
    input logic [1:0] free_fresh_left_flags,
    input logic [1:0] free_fresh_room_flags,
    input logic [FreeLists-1:0] free_list_abandon,
    input logic [2:0] free_list_pops,
    input page_count_t free_abandon_pages,
    input logic free_splice_grant,
    input logic free_poison_release,
    input logic free_chase_reserve,
    input logic free_restart_pending,

    // Bank reads and their one-hot lanes
    input logic [NumBanks-1:0] bank_read_valid,
    input logic [NumBanks-1:0] bank_read_chase,
    input logic [NumBanks-1:0][1:0] bank_read_index,
    input logic [NumBanks-1:0][NumUplinks-1:0] bank_read_lanes,

    // Error event queues, one per bank and one for the chain RAM
    input logic [NumBanks:0] ecc_push,
    input logic [NumBanks:0] ecc_in_ready
);

  localparam int unsigned ChainEntries = NumSlots * NumLinks;
  localparam logic [1:0] ListIdle = 2'd0;
  localparam logic [1:0] ListSplice = 2'd3;

  // Mirrors of the written chains
  page_t next_page_q[NumPages];
  chain_desc_t chain_q[ChainEntries];
  logic [NumPages-1:0] owned_q;
  logic [NumPages-1:0] queued_q;

  logic wr_accept;
  logic rel_accept;
  logic take_double;
  logic flush_early;
  logic flush_slot_wrong;
  logic done_unexpected;
  logic [NumUplinks-1:0] rsp_unexpected;
  logic [NumUplinks-1:0] rsp_kind_wrong;

  int unsigned writes_accepted_q;
  int unsigned writes_landed_q;
  int unsigned flush_need_q[$];
  slot_t flush_slot_q[$];
  slot_t release_slot_q[$];
  rd_kind_e lane_kind_q[NumUplinks][$];
  longint unsigned lane_edge_q[NumUplinks][$];
  longint unsigned edge_count_q;
  logic [NumUplinks-1:0] rsp_early;

  assign wr_accept  = pa_bm_wr_valid && bm_pa_wr_ready;
  assign rel_accept = st_bm_rel_valid && bm_st_rel_ready;

  // Conservation
  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(bm_mon_occupancy.used) + 32'(bm_mon_occupancy.free) +
                   32'(bm_mon_occupancy.lost) == NumPages)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Free pages are the never-used pages plus the lists
  logic [PageCountW+2:0] list_total;
  int unsigned splicing;

  always_comb begin
    list_total = '0;
    splicing   = 0;
    for (int list = 0; list < FreeLists; list++) begin
      list_total = list_total + (PageCountW + 3)'(free_list_count[list]);
      if (free_list_state[list] == ListSplice) begin
        splicing++;
      end
    end
  end

  a_free_lists :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(bm_mon_occupancy.free) == 32'(free_fresh_left) + 32'(list_total))
  else bw_sva_pkg::fail($sformatf("%m"));

  // A restart finds nothing in flight and hands out no page in its cycle
  a_restart_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   free_restart |-> pa_bm_page_take == 2'b00 && !st_bm_rel_valid &&
                   writes_accepted_q == writes_landed_q && release_slot_q.size() == 0)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_queue_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(free_queue_count) + 32'(free_chases_open) <= ReadyQueueDepth)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_one_splice :
  assert property (@(posedge clk) disable iff (!rst_n) splicing == 32'(free_splice_active))
  else bw_sva_pkg::fail($sformatf("%m"));

  // A splice grant never meets a poisoned release, which the spliced page counts leave out
  a_grant_in_splice :
  assert property (@(posedge clk) disable iff (!rst_n) free_splice_grant |-> free_splice_active)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_splice_not_poisoned :
  assert property (@(posedge clk) disable iff (!rst_n) free_splice_active |-> !free_poison_release)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The chase reserve formed a cycle ahead matches the lists
  logic chase_possible;

  always_comb begin
    chase_possible = 1'b0;
    for (int list = 0; list < FreeLists; list++) begin
      if (free_list_state[list] == ListIdle && free_list_count[list] != '0) begin
        chase_possible = 1'b1;
      end
    end
  end

  a_chase_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
                   free_chase_reserve == (chase_possible && !free_restart_pending))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Never-used pages come at most two a cycle
  a_fresh_push_max :
  assert property (@(posedge clk) disable iff (!rst_n) free_fresh_push <= 2'd2)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Push flags registered ahead match the counter and the room
  a_fresh_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
                   free_fresh_left_flags == {free_fresh_left >= page_count_t'(2), free_fresh_left != '0} &&
                   free_fresh_room_flags == {free_fresh_room >= 5'd2, free_fresh_room != '0})
  else bw_sva_pkg::fail($sformatf("%m"));

  // Pops and abandoned pages counted a cycle ahead match the lists they come from
  logic [2:0] list_pops;
  logic [PageCountW+2:0] abandon_pages;

  always_comb begin
    list_pops = '0;
    abandon_pages = '0;
    for (int list = 0; list < FreeLists; list++) begin
      list_pops = list_pops + 3'(free_list_pop[list]);
      if (free_list_abandon[list]) begin
        abandon_pages = abandon_pages + (PageCountW + 3)'(free_list_count[list]);
      end
    end
  end

  a_pops_counted :
  assert property (@(posedge clk) disable iff (!rst_n) free_list_pops == list_pops)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_abandon_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (PageCountW + 3)'(free_abandon_pages) == abandon_pages)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The one-hot lane of a bank read names its reader
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    a_lanes_onehot :
    assert property (@(posedge clk) disable iff (!rst_n)
                     bank_read_lanes[bank] == ((bank_read_valid[bank] && !bank_read_chase[bank]) ?
                                               NumUplinks'(1) << bank_read_index[bank] : '0))
    else bw_sva_pkg::fail($sformatf("%m"));
  end

  // A list longer than one page must continue past its head
  for (genvar list = 0; list < FreeLists; list++) begin : g_list
    a_list_linked :
    assert property (@(posedge clk) disable iff (!rst_n)
                     free_list_pop[list] && free_list_count[list] > page_count_t'(1) |->
                     free_list_rsp_desc[list].next_valid)
    else bw_sva_pkg::fail($sformatf("%m"));
  end

  // Every error event finds room
  a_ecc_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) (ecc_push & ~ecc_in_ready) == '0)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Ready queue handout
  a_take_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pa_bm_page_take[1] |-> pa_bm_page_take[0])
  else bw_sva_pkg::fail($sformatf("%m"));

  a_take_valid0 :
  assert property (@(posedge clk) disable iff (!rst_n) pa_bm_page_take[0] |-> bm_pa_page_valid[0])
  else bw_sva_pkg::fail($sformatf("%m"));

  a_take_valid1 :
  assert property (@(posedge clk) disable iff (!rst_n) pa_bm_page_take[1] |-> bm_pa_page_valid[1])
  else bw_sva_pkg::fail($sformatf("%m"));

  a_valid_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) bm_pa_page_valid[1] |-> bm_pa_page_valid[0])
  else bw_sva_pkg::fail($sformatf("%m"));

  a_pages_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bm_pa_page_valid[1] |-> bm_pa_page[0] != bm_pa_page[1])
  else bw_sva_pkg::fail($sformatf("%m"));

  a_page_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bm_pa_page_valid[0] && !pa_bm_page_take[0] && !free_restart |=>
                   bm_pa_page_valid[0] && $stable(
      bm_pa_page[0]
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Flag a page taken while it is still owned
  always_comb begin
    take_double = 1'b0;
    for (int index = 0; index < 2; index++) begin
      if (pa_bm_page_take[index] && owned_q[bm_pa_page[index]]) begin
        take_double = 1'b1;
      end
    end
  end

  a_no_double_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !take_double)
  else bw_sva_pkg::fail($sformatf("%m"));

  // A splice links its chain in front of the list it holds, and the list stays put meanwhile
  page_desc_t splice_link;

  assign splice_link = page_desc_t'(free_splice_desc[31:0]);

  a_splice_links_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   free_splice_active |->
                   splice_link.next_page == free_list_head[free_splice_target] &&
                   splice_link.next_valid == (free_list_count[free_splice_target] != '0))
  else bw_sva_pkg::fail($sformatf("%m"));

  // A page enters the ready queue only from a free list or the never-used pages, so it is
  // neither queued nor owned at that moment
  logic push_held;

  always_comb begin
    push_held = 1'b0;
    for (int source = 0; source < FreeLists + 2; source++) begin
      if (free_push_valid[source] &&
          (queued_q[free_push_page[source]] || owned_q[free_push_page[source]])) begin
        push_held = 1'b1;
      end
    end
  end

  a_push_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) !push_held)
  else bw_sva_pkg::fail($sformatf("%m"));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else if (free_restart) begin
      queued_q <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (pa_bm_page_take[index]) begin
          queued_q[bm_pa_page[index]] <= 1'b0;
        end
      end
      for (int source = 0; source < FreeLists + 2; source++) begin
        if (free_push_valid[source]) begin
          queued_q[free_push_page[source]] <= 1'b1;
        end
      end
    end
  end

  // Track ownership from take to release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else if (free_restart) begin
      owned_q <= '0;
    end else begin
      if (rel_accept) begin
        for (int link = 0; link < NumLinks; link++) begin
          if (st_bm_rel.chain_mask[link] && !st_bm_rel.poison_mask[link]) begin
            page_t page;
            int pages;
            page  = chain_q[int'(st_bm_rel.slot)*NumLinks+link].head;
            pages = int'(chain_q[int'(st_bm_rel.slot)*NumLinks+link].pages);
            for (int step = 0; step < pages; step++) begin
              owned_q[page] <= 1'b0;
              page = next_page_q[page];
            end
          end
        end
      end
      for (int index = 0; index < 2; index++) begin
        if (pa_bm_page_take[index]) begin
          owned_q[bm_pa_page[index]] <= 1'b1;
        end
      end
    end
  end

  // Mirror next pointers and chain descriptors
  always_ff @(posedge clk) begin
    if (wr_accept && (pa_bm_wr.kind == WR_PAGE || pa_bm_wr.kind == WR_LAST)) begin
      next_page_q[pa_bm_wr.page] <= pa_bm_wr.desc.next_page;
    end
    if (wr_accept && pa_bm_wr.kind == WR_LAST) begin
      chain_q[int'(pa_bm_wr.slot)*NumLinks+int'(pa_bm_wr.link)] <= pa_bm_wr.chain;
    end
  end

  // Flush leaves only after the writes ahead of it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_accepted_q <= 0;
      writes_landed_q   <= 0;
      flush_need_q.delete();
      flush_slot_q.delete();
    end else begin
      if (wr_accept && pa_bm_wr.kind == WR_FLUSH) begin
        flush_need_q.push_back(writes_accepted_q);
        flush_slot_q.push_back(pa_bm_wr.slot);
      end
      if (wr_accept && pa_bm_wr.kind != WR_FLUSH) begin
        writes_accepted_q <= writes_accepted_q + 1;
      end
      if (wr_land) begin
        writes_landed_q <= writes_landed_q + 1;
      end
      if (bm_st_flush_valid && flush_need_q.size() != 0) begin
        void'(flush_need_q.pop_front());
        void'(flush_slot_q.pop_front());
      end
    end
  end

  always_comb begin
    flush_early = 1'b0;
    flush_slot_wrong = 1'b0;
    if (bm_st_flush_valid) begin
      if (flush_need_q.size() == 0) begin
        flush_early = 1'b1;
      end else begin
        flush_early = writes_landed_q < flush_need_q[0];
        flush_slot_wrong = bm_st_flush_slot != flush_slot_q[0];
      end
    end
  end

  a_flush_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) !flush_early)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_flush_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !flush_slot_wrong)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Release completions match requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_slot_q.delete();
    end else begin
      if (rel_accept) begin
        release_slot_q.push_back(st_bm_rel.slot);
      end
      if (bm_st_rel_done_valid && release_slot_q.size() != 0) begin
        void'(release_slot_q.pop_front());
      end
    end
  end

  always_comb begin
    done_unexpected = 1'b0;
    if (bm_st_rel_done_valid) begin
      done_unexpected = release_slot_q.size() == 0 || release_slot_q[0] != bm_st_rel_done_slot;
    end
  end

  a_release_done :
  assert property (@(posedge clk) disable iff (!rst_n) !done_unexpected)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Count edges, so each lane read knows its transfer edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_count_q <= 0;
    end else begin
      edge_count_q <= edge_count_q + 1;
    end
  end

  // Responses only for accepted requests, in order, and never sooner than BmReadLatency
  for (genvar lane = 0; lane < NumUplinks; lane++) begin : g_lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_kind_q[lane].delete();
        lane_edge_q[lane].delete();
      end else begin
        if (bm_fmt_rsp_valid[lane] && lane_kind_q[lane].size() != 0) begin
          void'(lane_kind_q[lane].pop_front());
          void'(lane_edge_q[lane].pop_front());
        end
        if (fmt_bm_req_valid[lane] && bm_fmt_req_ready[lane]) begin
          lane_kind_q[lane].push_back(fmt_bm_req[lane].kind);
          lane_edge_q[lane].push_back(edge_count_q);
        end
      end
    end

    always_comb begin
      rsp_unexpected[lane] = 1'b0;
      rsp_kind_wrong[lane] = 1'b0;
      rsp_early[lane] = 1'b0;
      if (bm_fmt_rsp_valid[lane]) begin
        rsp_unexpected[lane] = lane_kind_q[lane].size() == 0;
        rsp_kind_wrong[lane] = lane_kind_q[lane].size() != 0 &&
            bm_fmt_rsp[lane].kind != lane_kind_q[lane][0];
        rsp_early[lane] = lane_edge_q[lane].size() != 0 &&
            edge_count_q - lane_edge_q[lane][0] < longint'(BmReadLatency);
      end
    end

    a_rsp_not_early :
    assert property (@(posedge clk) disable iff (!rst_n) !rsp_early[lane])
    else bw_sva_pkg::fail($sformatf("%m"));

    a_rsp_for_request :
    assert property (@(posedge clk) disable iff (!rst_n) !rsp_unexpected[lane])
    else bw_sva_pkg::fail($sformatf("%m"));

    a_rsp_order :
    assert property (@(posedge clk) disable iff (!rst_n) !rsp_kind_wrong[lane])
    else bw_sva_pkg::fail($sformatf("%m"));

    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     fmt_bm_req_valid[lane] && !bm_fmt_req_ready[lane] |=>
                     fmt_bm_req_valid[lane] && $stable(
        fmt_bm_req[lane]
    ))
    else bw_sva_pkg::fail($sformatf("%m"));
  end

  // Chain final reports. A chain is final once per slice, and a slot is released before it
  // opens again.
  logic [NumSlots-1:0][NumLinks-1:0] final_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_seen_q <= '0;
    end else begin
      if (bm_chain_final_valid) begin
        final_seen_q[bm_chain_final.slot][bm_chain_final.link] <= 1'b1;
      end
      if (rel_accept) begin
        final_seen_q[st_bm_rel.slot] <= '0;
      end
    end
  end

  a_final_after_land :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bm_chain_final_valid |-> $past(wr_chain_land) &&
                   bm_chain_final.slot == $past(wr_head_slot) &&
                   bm_chain_final.link == $past(wr_head_link))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_land_reported :
  assert property (@(posedge clk) disable iff (!rst_n) wr_chain_land |=> bm_chain_final_valid)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_final_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bm_chain_final_valid |-> !final_seen_q[bm_chain_final.slot][bm_chain_final.link])
  else bw_sva_pkg::fail($sformatf("%m"));

  // Only the three write kinds enter the write path
  a_wr_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_accept |-> pa_bm_wr.kind inside {WR_PAGE, WR_FLUSH, WR_LAST})
  else bw_sva_pkg::fail($sformatf("%m"));

  // Request stability on the write and release ports
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pa_bm_wr_valid && !bm_pa_wr_ready |=> pa_bm_wr_valid && $stable(
      pa_bm_wr
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   st_bm_rel_valid && !bm_st_rel_ready |=> st_bm_rel_valid && $stable(
      st_bm_rel
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_buffer_mgr bw_buffer_mgr_sva u_bw_buffer_mgr_sva (
    .clk                 (clk),
    .rst_n               (local_rst_n),
    .bm_pa_page_valid    (bm_pa_page_valid),
    .bm_pa_page          (bm_pa_page),
    .pa_bm_page_take     (pa_bm_page_take),
    .pa_bm_wr_valid      (pa_bm_wr_valid),
    .pa_bm_wr            (pa_bm_wr),
    .bm_pa_wr_ready      (bm_pa_wr_ready),
    .wr_land             (wr_land),
    .bm_st_flush_valid   (bm_st_flush_valid),
    .bm_st_flush_slot    (bm_st_flush_slot),
    .st_bm_rel_valid     (st_bm_rel_valid),
    .st_bm_rel           (st_bm_rel),
    .bm_st_rel_ready     (bm_st_rel_ready),
    .bm_st_rel_done_valid(bm_st_rel_done_valid),
    .bm_st_rel_done_slot (bm_st_rel_done_slot),
    .bm_chain_final_valid(bm_chain_final_valid),
    .bm_chain_final      (bm_chain_final),
    .wr_chain_land       (wr_chain_land),
    .wr_head_slot        (wr_head_q.slot),
    .wr_head_link        (wr_head_q.link),
    .fmt_bm_req_valid    (fmt_bm_req_valid),
    .fmt_bm_req          (fmt_bm_req),
    .bm_fmt_req_ready    (bm_fmt_req_ready),
    .bm_fmt_rsp_valid    (bm_fmt_rsp_valid),
    .bm_fmt_rsp          (bm_fmt_rsp),
    .bm_mon_occupancy    (bm_mon_occupancy),
    .free_fresh_left     (u_free.fresh_left),
    .free_list_count     (u_free.list_count_q),
    .free_list_state     (u_free.list_state_q),
    .free_list_pop       (u_free.list_pop),
    .free_list_rsp_desc  (u_free.list_rsp_desc_q),
    .free_splice_active  (u_free.splice_active_q),
    .free_queue_count    (u_free.queue_count_q),
    .free_chases_open    (u_free.chases_open),
    .free_list_head      (u_free.list_head_q),
    .free_splice_target  (u_free.splice_target_q),
    .free_splice_desc    (u_free.splice_desc_q),
    .free_push_valid     (u_free.push_valid),
    .free_push_page      (u_free.push_page),
    .free_restart        (u_free.restart),
    .free_fresh_push     (u_free.fresh_push),
    .free_fresh_room     (u_free.fresh_room),
    .free_fresh_left_flags({u_free.fresh_two_left_q, u_free.fresh_one_left_q}),
    .free_fresh_room_flags({u_free.fresh_room_two_q, u_free.fresh_room_one_q}),
    .free_list_abandon   (u_free.list_abandon),
    .free_list_pops      (u_free.list_pops_q),
    .free_abandon_pages  (u_free.abandon_pages_q),
    .free_splice_grant   (u_free.bank_free_splice_req_grant),
    .free_poison_release (u_free.poison_release),
    .free_chase_reserve  (u_free.chase_reserve_q),
    .free_restart_pending(u_free.restart_pending_q),
    .bank_read_valid     (bank_read_valid_s5),
    .bank_read_chase     (bank_read_chase_s5),
    .bank_read_index     (bank_read_index_s5),
    .bank_read_lanes     (bank_read_lanes_s5),
    .ecc_push            (ecc_push),
    .ecc_in_ready        (ecc_in_ready)
);
