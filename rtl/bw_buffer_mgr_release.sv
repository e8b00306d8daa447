// Chain release engine

module bw_buffer_mgr_release
  import bw_pkg::*;
#(
    localparam int unsigned ChainAddrW = $clog2(NumSlots * NumLinks)
) (
    input logic clk,
    input logic rst_n,

    // Release requests
    input logic st_bm_rel_valid,
    input release_req_t st_bm_rel,
    output logic bm_st_rel_ready,
    output logic bm_st_rel_done_valid,
    output slot_t bm_st_rel_done_slot,

    // Chain descriptor reads
    output logic rel_chain_req_valid,
    output logic [ChainAddrW-1:0] rel_chain_req_addr,
    output logic rel_chain_req_poisoned,
    input logic chain_rel_req_grant,
    input logic chain_rel_rsp_valid,
    input page_t chain_rel_rsp_head,
    input page_t chain_rel_rsp_tail,
    input logic [ChainPagesW-1:0] chain_rel_rsp_pages,
    input logic chain_rel_rsp_poisoned,
    input logic chain_rel_rsp_uncorrectable,

    // Chains to the free lists
    output logic rel_free_valid,
    output page_t rel_free_head,
    output page_t rel_free_tail,
    output logic [ChainPagesW-1:0] rel_free_pages,
    output logic rel_free_poisoned,
    input logic free_rel_ready
);

  localparam int unsigned BufferDepth = 4;
  localparam int unsigned BufferCountW = $clog2(BufferDepth + 1);
  localparam int unsigned EntryW = 2 * PageW + ChainPagesW + 1;
  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = NumLinks / GroupSize;

  logic busy_q;
  slot_t slot_q;
  link_mask_t remaining_q;
  link_mask_t poison_q;
  logic [BufferCountW-1:0] pending_q;
  logic done_q;

  link_t link;
  link_mask_t link_onehot;
  logic [NumGroups-1:0] group_any;
  logic [NumGroups-1:0] group_first;
  logic [BufferCountW-1:0] buffer_count;
  logic [EntryW-1:0] buffer_out;
  logic accept;
  logic finish;
  logic rsp_drop;
  logic [ChainPagesW-1:0] rsp_pages;

  assign bm_st_rel_ready = !busy_q;
  assign accept = st_bm_rel_valid && !busy_q;

  // Pick the lowest unread link in two levels of eight and three, because one search across
  // all 24 links was built as a carry ripple that did not fit the cycle once placed
  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      group_any[group] = |remaining_q[group*GroupSize+:GroupSize];
    end
  end

  assign group_first = NumGroups'(lowest_onehot(SearchW'(group_any)));

  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      link_onehot[group*GroupSize+:GroupSize] = group_first[group] ?
          GroupSize'(lowest_onehot(SearchW'(remaining_q[group*GroupSize+:GroupSize]))) : '0;
    end
  end

  // Encode the picked link
  assign link = LinkW'(onehot_index(SearchW'(link_onehot)));

  assign rel_chain_req_valid = busy_q && group_any != '0 &&
      (BufferCountW'(pending_q) + buffer_count) < BufferCountW'(BufferDepth);
  assign rel_chain_req_addr = ChainAddrW'({slot_q, 4'b0}) + ChainAddrW'({slot_q, 3'b0}) +
      ChainAddrW'(link);
  assign rel_chain_req_poisoned = (poison_q & link_onehot) != '0;

  // Track the release in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      remaining_q <= '0;
    end else if (accept) begin
      busy_q <= 1'b1;
      remaining_q <= st_bm_rel.chain_mask;
    end else begin
      if (rel_chain_req_valid && chain_rel_req_grant) begin
        remaining_q <= remaining_q & ~link_onehot;
      end
      if (finish) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_q   <= st_bm_rel.slot;
      poison_q <= st_bm_rel.poison_mask;
    end
  end

  // Count reads in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + BufferCountW'(rel_chain_req_valid && chain_rel_req_grant) -
          BufferCountW'(chain_rel_rsp_valid);
    end
  end

  // Drop a chain whose descriptor is uncorrectable without counting its pages, because neither
  // its pointers nor its page count can be trusted
  assign rsp_drop  = chain_rel_rsp_poisoned || chain_rel_rsp_uncorrectable;
  assign rsp_pages = chain_rel_rsp_uncorrectable ? '0 : chain_rel_rsp_pages;

  // Queue descriptors for the splice
  bw_fifo #(
      .WIDTH(EntryW),
      .DEPTH(BufferDepth),
      .HEAD_REG(1'b1)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(chain_rel_rsp_valid),
      .in_ready(),
      .in_data({rsp_drop, chain_rel_rsp_head, chain_rel_rsp_tail, rsp_pages}),
      .out_valid(rel_free_valid),
      .out_ready(free_rel_ready),
      .out_data(buffer_out),
      .count(buffer_count)
  );

  assign {rel_free_poisoned, rel_free_head, rel_free_tail, rel_free_pages} = buffer_out;

  // Report the released slot
  assign finish = busy_q && remaining_q == '0 && pending_q == '0 && buffer_count == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= finish;
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      bm_st_rel_done_slot <= slot_q;
    end
  end

  assign bm_st_rel_done_valid = done_q;

endmodule
