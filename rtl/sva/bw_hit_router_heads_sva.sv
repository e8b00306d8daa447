// Hit router link heads checker

module bw_hit_router_heads_sva
  import bw_pkg::*;
  import bw_hit_router_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic alive,
    input logic running,
    input link_mask_t next_mask,
    input link_mask_t window_union,
    input link_mask_t armed_mask,
    input logic armed_hold,
    input logic window_changing,
    input window_tag_t view_tag,
    input window_tag_t head_tag,
    input logic [NumLinks-1:0] rx_valid,
    input logic [NumLinks-1:0] head_valid,
    input logic [NumLinks-1:0] head_fresh,
    input logic [NumLinks-1:0] head_beyond,
    input logic [NumLinks-1:0] head_undecided,
    input logic [NumLinks-1:0] head_waiting,
    input rx_item_t [NumLinks-1:0] head_item,
    input link_mask_t crowded,
    input tick_time_t hold_bound,
    input logic hold_at_end,
    input logic open_pending,
    input logic [NumLinks-1:0] head_far,
    input tick_time_t window_end,
    input slice_ticks_t newest_ticks,
    input tick_time_t [CursorCopies-1:0] far_end,
    input logic depth_hold,
    input logic open_hold,
    input logic credit_hold,
    input logic rtr_st_beyond,
    input logic rtr_st_far,
    input link_mask_t rtr_adm_waiting,
    input link_mask_t rtr_adm_armed_hold
);

  link_mask_t counted_links;
  link_mask_t asking_links;
  logic [NumLinks-1:0] early_heads;
  logic [NumLinks-1:0] early_last;

  assign counted_links = next_mask | window_union | armed_mask;

  // Let an undecided head ask only by the next slice's mask or an open slice's mask
  assign asking_links  = ~head_undecided | next_mask | window_union;

  // Count a link as waiting only while one of the three masks holds it
  a_waiting_in_masks :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |=> (rtr_adm_waiting & ~$past(counted_links)) == '0)
  else bw_sva_pkg::fail($sformatf("%m"));

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    // Count a fresh head beyond the window by any of the three masks
    a_waiting_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
      running && head_valid[link] && head_fresh[link] && head_beyond[link] ##1
      running && counted_links[link] |=> rtr_adm_waiting[link])
    else bw_sva_pkg::fail($sformatf("%m"));

    // Ask for a slide for every waiting head, a removed link's among them, unless the close gate
    // holds window-depth closes back
    a_waiting_head_asks :
    assert property (@(posedge clk) disable iff (!rst_n)
      alive && head_valid[link] && head_fresh[link] && head_waiting[link] &&
      asking_links[link] && !window_changing && head_tag == view_tag && !open_hold
      |=> rtr_st_beyond)
    else bw_sva_pkg::fail($sformatf("%m"));

    // Compare each head with the bound, keep the last compare while the head refills and forget
    // it once the receiver is empty
    assign early_heads[link] = head_valid[link] ? head_item[link].tick_time < hold_bound :
        early_last[link] && rx_valid[link];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_last <= '0;
    end else begin
      early_last <= early_heads;
    end
  end

  // Raise the gate from last cycle's crowded links and the head compares of the cycle before
  a_depth_hold_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n ##1 rst_n |=> depth_hold == |($past(crowded) & $past(early_heads, 2)))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Hold the slide requests with the gate, and for two cycles after an open that moved a bound
  // at the window end while a link was crowded
  a_open_hold_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n ##1 rst_n ##1 rst_n |=> open_hold == (|($past(crowded) & $past(early_heads, 2)) ||
        ($past(hold_at_end, 2) && ($past(open_pending, 2) || $past(open_pending, 3)) &&
         |$past(crowded))))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Drop the far credit with the gate, and while a bound at the window end has a crowded head
  // short of the far end
  a_credit_hold_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n ##1 rst_n |=> credit_hold == (|($past(crowded) & $past(early_heads, 2)) ||
        ($past(hold_at_end, 2) && |($past(crowded) & ~$past(head_far)))))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Flag a head for an armed set's HOLD only while the armed set is a HOLD set
  a_armed_hold_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && !armed_hold |=> rtr_adm_armed_hold == '0)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Ask for no slide while the gate is closed
  a_depth_hold_no_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    depth_hold |=> !rtr_st_beyond && !rtr_st_far)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Form every copy of the far end as the full sum of last cycle's window end and FarSlices
  // slice lengths
  a_far_end_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) |->
        far_end == {CursorCopies{$past(window_end + (tick_time_t'(newest_ticks) << FarShift))}})
  else bw_sva_pkg::fail($sformatf("%m"));

  // Ask for no slide to close a slice just opened
  a_open_hold_no_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_hold |=> !rtr_st_beyond)
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_hit_router_heads bw_hit_router_heads_sva u_bw_hit_router_heads_sva (
    .clk(clk),
    .rst_n(rst_n),
    .alive(rtr_heads_alive),
    .running(rtr_heads_running),
    .next_mask(rtr_heads_next_mask),
    .window_union(rtr_heads_window_union),
    .armed_mask(rtr_heads_armed_mask),
    .armed_hold(rtr_heads_armed_hold),
    .window_changing(rtr_heads_window_changing),
    .view_tag(rtr_heads_view_tag),
    .head_tag(head_tag_q),
    .rx_valid(rx_rtr_valid),
    .head_valid(head_valid_q),
    .head_fresh(head_fresh_q),
    .head_beyond(head_beyond_q),
    .head_undecided(undecided_q),
    .head_waiting(heads_rtr_waiting),
    .head_item(head_item_q),
    .crowded(rtr_heads_crowded),
    .hold_bound(rtr_heads_hold_bound),
    .hold_at_end(rtr_heads_hold_at_end),
    .open_pending(rtr_heads_open_pending),
    .head_far(head_far_q),
    .window_end(rtr_heads_window_end),
    .newest_ticks(rtr_heads_newest_ticks),
    .far_end(far_end),
    .depth_hold(depth_hold_q),
    .open_hold(open_hold_q),
    .credit_hold(credit_hold_q),
    .rtr_st_beyond(rtr_st_beyond),
    .rtr_st_far(rtr_st_far),
    .rtr_adm_waiting(rtr_adm_waiting),
    .rtr_adm_armed_hold(rtr_adm_armed_hold)
);
