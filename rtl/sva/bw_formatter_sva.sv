// Formatter lane checker

module bw_formatter_sva
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic us_fmt_start_valid,
    input logic fmt_us_idle,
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
    input logic [2:0] page_count_q,
    input logic [2:0] page_reserved_q,
    input logic [2:0] chain_reserved_q,
    input logic page_issue,
    input logic chase_tag_valid,
    input logic chase_tag_in_ready,
    input logic [2:0] chase_tag_count,
    input logic chain_buf_in_ready,
    input logic [2:0] pair_buf_count,
    input logic pair_move,
    input logic event_pair_push,
    input logic event_pair_in_ready,
    input logic keep_valid,
    input logic pack_valid,
    input logic event_page_wanted,
    input logic event_page_spent,
    input logic emit_page_pop,
    input logic [2:0] chain_buf_count,
    input logic [1:0] block_buf_count
);

  localparam int unsigned PageBufDepth = 4;
  localparam int unsigned ChainBufDepth = 4;

  logic [7:0] reads_in_flight_q;
  logic req_fire;

  assign req_fire = fmt_bm_req_valid && bm_fmt_req_ready;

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
  assert property (@(posedge clk) disable iff (!rst_n)
      bm_fmt_rsp_valid |-> reads_in_flight_q != '0)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_page_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      bm_fmt_rsp_valid && bm_fmt_rsp_kind == RD_PAGE |-> page_count_q < 3'(PageBufDepth))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_page_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_reserved_q <= 3'(PageBufDepth) && page_count_q <= page_reserved_q)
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
  assert property (@(posedge clk) disable iff (!rst_n) block_buf_count <= 2'd2)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) page_issue |-> chase_tag_in_ready)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_tag_per_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      bm_fmt_rsp_valid && bm_fmt_rsp_kind == RD_PAGE |-> chase_tag_valid)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_tag_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      chase_tag_count + page_count_q == page_reserved_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_idle_no_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      fmt_us_idle |-> !fmt_bm_req_valid && reads_in_flight_q == '0)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_idle_no_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
      fmt_us_idle |-> !keep_valid && !pack_valid && page_count_q == '0 && !pair_move)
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
    .rst_n(rst_n),
    .us_fmt_start_valid(us_fmt_start_valid),
    .fmt_us_idle(fmt_us_idle),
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
    .page_count_q(page_count_q),
    .page_reserved_q(page_reserved_q),
    .chain_reserved_q(chain_reserved_q),
    .page_issue(page_issue),
    .chase_tag_valid(u_walk.chase_tag_valid),
    .chase_tag_in_ready(u_walk.chase_tag_in_ready),
    .chase_tag_count(u_walk.chase_tag_count),
    .chain_buf_in_ready(u_walk.chain_buf_in_ready),
    .pair_buf_count(u_walk.pair_buf_count),
    .pair_move(pair_move),
    .event_pair_push(u_pairs.bound_valid_q),
    .event_pair_in_ready(u_pairs.pair_buf_in_ready),
    .keep_valid(u_filter.keep_valid_q),
    .pack_valid(u_filter.pack_valid_q),
    .event_page_wanted(u_emit.event_blocks && u_emit.ev_wants_page),
    .event_page_spent(u_filter.pack_kept_q == u_emit.ev_read_q),
    .emit_page_pop(emit_fmt_page_pop),
    .chain_buf_count(u_walk.chain_buf_count),
    .block_buf_count(u_walk.block_buf_count)
);
