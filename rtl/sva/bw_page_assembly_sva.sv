// Page assembly checker

module bw_page_assembly_sva
  import bw_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 16,
    parameter int unsigned CHAIN_W = 1,
    localparam int unsigned QueueCountW = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] rtr_pa_valid,
    input rtr_item_t [1:0] rtr_pa_item,
    input logic pa_rtr_ready,
    input logic [1:0] bm_pa_page_valid,
    input page_t [1:0] bm_pa_page,
    input logic [1:0] pa_bm_page_take,
    input logic pa_bm_wr_valid,
    input wr_req_t pa_bm_wr,
    input logic bm_pa_wr_ready,
    input logic [1:0] pa_mon_valid,

    input logic walk_busy,
    input logic walk_step,
    input logic walk_found,
    input logic walk_flush_push,
    input logic [1:0] walk_flush_copies,
    input logic [NumLinks-1:0] walk_open_chains,
    input logic [QueueCountW-1:0] queue_count,
    input logic [QueueCountW:0] queue_claimed,
    input logic [1:0] push_valid,
    input link_t [1:0] lane_link,
    input logic [1:0] lane_valid,
    input logic [1:0] lane_placed,
    input logic [1:0] lane_take,
    input logic [1:0] lane_finalize,
    input logic [1:0][ChainHitsW-1:0] lane_chain_hits,
    input logic [1:0][ChainPagesW-1:0] lane_chain_pages,
    input logic [1:0] lane_read,
    input logic [1:0][CHAIN_W-1:0] lane_chain,
    input logic [1:0][CHAIN_W-1:0] lane_chain_stored,
    input logic [1:0] lane_slot_trunc,
    input logic [1:0] lane_slot_trunc_stored
);


  logic [NumPages-1:0] staged_q;
  logic [NumPages-1:0] staged_d;
  logic [NumLinks-1:0][ChainHitsW-1:0] placed_q;
  logic [NumLinks-1:0][ChainPagesW-1:0] taken_q;
  logic wr_fire;
  logic wr_page;


  assign wr_fire = pa_bm_wr_valid && bm_pa_wr_ready;
  assign wr_page = pa_bm_wr.kind == WR_PAGE || pa_bm_wr.kind == WR_LAST;

  // Pages from take until their page write leaves
  always_comb begin
    staged_d = staged_q;
    if (wr_fire && wr_page) begin
      staged_d[pa_bm_wr.page] = 1'b0;
    end
    if (pa_bm_page_take[0]) begin
      staged_d[bm_pa_page[0]] = 1'b1;
    end
    if (pa_bm_page_take[1]) begin
      staged_d[bm_pa_page[1]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q <= '0;
    end else begin
      staged_q <= staged_d;
    end
  end

  // Count placed hits and pages of each link's open chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed_q <= '0;
      taken_q  <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_finalize[lane]) begin
          placed_q[lane_link[lane]] <= ChainHitsW'(lane_placed[lane]);
          taken_q[lane_link[lane]]  <= ChainPagesW'(lane_take[lane]);
        end else if (lane_placed[lane]) begin
          placed_q[lane_link[lane]] <= placed_q[lane_link[lane]] + 1'b1;
          taken_q[lane_link[lane]]  <= taken_q[lane_link[lane]] + ChainPagesW'(lane_take[lane]);
        end
      end
    end
  end

  // Handshakes
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pa_bm_wr_valid && !bm_pa_wr_ready |=>
                   pa_bm_wr_valid && pa_bm_wr == $past(
      pa_bm_wr
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (pa_bm_page_take[0] |-> bm_pa_page_valid[0]) and
                   (pa_bm_page_take[1] |-> bm_pa_page_valid[1] && pa_bm_page_take[0]))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_router_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (|rtr_pa_valid) && !pa_rtr_ready |=> rtr_pa_valid == $past(
      rtr_pa_valid
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Only a valid lane holds a defined item
  for (genvar lane = 0; lane < 2; lane++) begin : g_held
    a_router_stable_item :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rtr_pa_valid[lane] && !pa_rtr_ready |=>
                     rtr_pa_item[lane] == $past(
        rtr_pa_item[lane]
    ))
    else bw_sva_pkg::fail($sformatf("%m"));
  end

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= QUEUE_DEPTH)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The decide stage pushes no more than the queue count already claimed for it
  a_claim_covers_pushes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(queue_count) + $countones(push_valid) <= 32'(queue_claimed))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The walk starts only from lane 0, and no item rides beside its token
  a_close_on_lane_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (rtr_pa_valid[1] |-> rtr_pa_item[1].kind != RTR_CLOSE) and
                   (rtr_pa_valid[0] && rtr_pa_item[0].kind == RTR_CLOSE |-> !rtr_pa_valid[1]))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_walk_stops_input :
  assert property (@(posedge clk) disable iff (!rst_n) walk_busy |-> !pa_rtr_ready)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Every link in the walk's set still holds its chain when it is stepped
  a_walk_step_found :
  assert property (@(posedge clk) disable iff (!rst_n) walk_step |-> walk_found)
  else bw_sva_pkg::fail($sformatf("%m"));

  // A flush marks its slice complete, so the walk must have ended every chain of the slot first
  a_walk_ends_chains :
  assert property (@(posedge clk) disable iff (!rst_n) walk_flush_push |-> walk_open_chains == '0)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The flush's kept copies follow the flush in every cycle
  a_walk_flush_copies :
  assert property (@(posedge clk) disable iff (!rst_n) walk_flush_copies == {2{walk_flush_push}})
  else bw_sva_pkg::fail($sformatf("%m"));

  a_lanes_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lane_valid[0] && lane_valid[1] |-> lane_link[0] != lane_link[1])
  else bw_sva_pkg::fail($sformatf("%m"));

  // An outcome leaves two cycles after its item was accepted
  a_outcome_per_hit :
  assert property (@(posedge clk) disable iff (!rst_n) pa_mon_valid[0] || pa_mon_valid[1] |-> $past(
      pa_rtr_ready, 2
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  // No page is handed out twice while it is staged, and every page written was staged
  for (genvar index = 0; index < 2; index++) begin : g_take
    a_page_unique :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pa_bm_page_take[index] |-> !staged_q[bm_pa_page[index]])
    else bw_sva_pkg::fail($sformatf("%m"));
  end

  a_take_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pa_bm_page_take[1] |-> bm_pa_page[0] != bm_pa_page[1])
  else bw_sva_pkg::fail($sformatf("%m"));

  a_page_was_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_fire && wr_page |-> staged_q[pa_bm_wr.page])
  else bw_sva_pkg::fail($sformatf("%m"));

  // Exactly the pages without a next page end a chain, and only the three write kinds are sent
  a_last_page_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_fire |-> pa_bm_wr.kind inside {WR_PAGE, WR_FLUSH, WR_LAST} &&
                   (pa_bm_wr.kind != WR_PAGE || pa_bm_wr.desc.next_valid) &&
                   (pa_bm_wr.kind != WR_LAST || !pa_bm_wr.desc.next_valid))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The decide stage works on the chain state and truncated flag that the read stage took with
  // its bypass, which must equal what is stored once the writes before it have landed
  for (genvar lane = 0; lane < 2; lane++) begin : g_bypass
    a_chain_bypass :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lane_read[lane] |-> lane_chain[lane] == lane_chain_stored[lane])
    else bw_sva_pkg::fail($sformatf("%m"));

    a_trunc_bypass :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lane_valid[lane] |-> lane_slot_trunc[lane] == lane_slot_trunc_stored[lane])
    else bw_sva_pkg::fail($sformatf("%m"));
  end

  // A finalized chain holds exactly the hits and pages placed in it
  for (genvar lane = 0; lane < 2; lane++) begin : g_chain
    a_chain_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lane_finalize[lane] |->
                     lane_chain_hits[lane] == placed_q[lane_link[lane]] &&
                     lane_chain_pages[lane] == taken_q[lane_link[lane]])
    else bw_sva_pkg::fail($sformatf("%m"));
  end

endmodule

bind bw_page_assembly bw_page_assembly_sva #(
    .QUEUE_DEPTH(QueueDepth),
    .CHAIN_W($bits(chain_state_t))
) u_bw_page_assembly_sva (
    .clk(clk),
    .rst_n(local_rst_n),
    .rtr_pa_valid(rtr_pa_valid),
    .rtr_pa_item(rtr_pa_item),
    .pa_rtr_ready(pa_rtr_ready),
    .bm_pa_page_valid(bm_pa_page_valid),
    .bm_pa_page(bm_pa_page),
    .pa_bm_page_take(pa_bm_page_take),
    .pa_bm_wr_valid(pa_bm_wr_valid),
    .pa_bm_wr(pa_bm_wr),
    .bm_pa_wr_ready(bm_pa_wr_ready),
    .pa_mon_valid(pa_mon_valid),
    .walk_busy(walk_busy_q),
    .walk_step(walk_step_s2),
    .walk_found(walk_match),
    .walk_flush_push(walk_flush_s2),
    .walk_flush_copies({walk_flush_trunc_s2, walk_flush_push_s2}),
    .walk_open_chains(walk_chains),
    .queue_count(queue_count),
    .queue_claimed(queue_claimed),
    .push_valid(push_valid),
    .lane_link(lane_link),
    .lane_valid(lane_valid),
    .lane_placed(lane_placed),
    .lane_take(lane_take),
    .lane_finalize(lane_finalize),
    .lane_chain_hits({lane_chain[1].hits, lane_chain[0].hits}),
    .lane_chain_pages({lane_chain[1].pages, lane_chain[0].pages}),
    .lane_read(lane_live),
    .lane_chain(chain_s2),
    .lane_chain_stored({chain_q[link_s2[1]], chain_q[link_s2[0]]}),
    .lane_slot_trunc(slot_trunc_s2),
    .lane_slot_trunc_stored({slot_trunc_q[item_s2[1].slot], slot_trunc_q[item_s2[0].slot]})
);
