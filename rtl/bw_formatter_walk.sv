// Formatter chain walker

module bw_formatter_walk
  import bw_pkg::*;
#(
    parameter int unsigned PageBufDepth = 4,
    parameter int unsigned ChainBufDepth = 4,
    localparam int unsigned TagCountW = $clog2(PageBufDepth + 1),
    localparam int unsigned ChainCountW = $clog2(ChainBufDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Record
    input logic fmt_walk_start,
    input link_mask_t fmt_walk_chain_mask,
    input logic fmt_walk_truncated,

    // Page reads
    output logic  walk_fmt_page_valid,
    output link_t walk_fmt_page_link,
    output page_t walk_fmt_page,
    input  logic  fmt_walk_page_issue,

    // Responses
    input logic fmt_walk_rsp_page,
    input logic fmt_walk_rsp_chain_end,
    input page_t fmt_walk_rsp_next_page,
    input logic fmt_walk_rsp_chain,
    input chain_desc_t fmt_walk_rsp_chain_desc,
    input logic fmt_walk_rsp_desc_bad,

    // Chain taken this cycle
    output logic walk_fmt_chain_pop,
    output link_t walk_fmt_chain_link,
    output logic [ChainHitsW-1:0] walk_fmt_chain_hits,
    output logic walk_fmt_chain_bad,

    // Block jobs
    output logic walk_emit_block_valid,
    output link_t walk_emit_block_link,
    output logic [ChainHitsW-1:0] walk_emit_block_hits,
    output logic walk_emit_block_desc_bad,
    input logic emit_walk_block_pop,
    output logic walk_emit_chains_taken
);

  localparam int unsigned BlockBufDepth = 2;
  localparam int unsigned BlockCountW = $clog2(BlockBufDepth + 1);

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

  // Chase tags
  logic chase_tag_valid;
  logic [0:0] chase_tag;
  logic chase_tag_in_ready;
  logic [TagCountW-1:0] chase_tag_count;
  logic unused_buf_status;

  // Chain descriptor buffer
  chain_entry_t chain_buf_in;
  chain_entry_t chain_buf_out;
  logic chain_buf_valid;
  logic chain_buf_in_ready;
  logic [ChainCountW-1:0] chain_buf_count;

  // Walker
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
  logic [BlockCountW-1:0] block_buf_count;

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

  // Mark the page reads whose next pointer the walker waits for
  bw_fifo #(
      .WIDTH(1),
      .DEPTH(PageBufDepth)
  ) u_chase_tags (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fmt_walk_page_issue),
      .in_ready(chase_tag_in_ready),
      .in_data(walk_pages_left_q != page_count_t'(1)),
      .out_valid(chase_tag_valid),
      .out_ready(fmt_walk_rsp_page),
      .out_data(chase_tag),
      .count(chase_tag_count)
  );

  // The reservation counters of the lane already guarantee room in every buffer
  assign unused_buf_status = ^{
    chase_tag_valid,
    chase_tag_in_ready,
    chase_tag_count,
    chain_buf_in_ready,
    chain_buf_count,
    block_buf_count
  };

  // Chain descriptor buffer
  assign chain_buf_in.desc_bad = fmt_walk_rsp_desc_bad;
  assign chain_buf_in.chain = fmt_walk_rsp_chain_desc;

  bw_fifo #(
      .WIDTH($bits(chain_entry_t)),
      .DEPTH(ChainBufDepth)
  ) u_chain_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fmt_walk_rsp_chain),
      .in_ready(chain_buf_in_ready),
      .in_data(chain_buf_in),
      .out_valid(chain_buf_valid),
      .out_ready(walk_take_chain),
      .out_data(chain_buf_out),
      .count(chain_buf_count)
  );

  // Take the next chain descriptor
  assign walk_pop_link = lowest_link(walk_pop_mask_q);
  assign walk_take_chain = walk_state_q == WALK_NEXT_CHAIN && chain_buf_valid &&
      (fmt_walk_truncated || block_buf_in_ready);
  assign walk_chain_bad = chain_buf_out.desc_bad;
  assign walk_chain_hits = walk_chain_bad ? '0 : chain_buf_out.chain.hits;

  // Pages follow from the hit count, every page but the last being full
  assign walk_chain_pages = page_count_t'((17'(walk_chain_hits) + 17'd15) >> 4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_pop_mask_q <= '0;
    end else if (fmt_walk_start) begin
      walk_pop_mask_q <= fmt_walk_chain_mask;
    end else if (walk_take_chain) begin
      walk_pop_mask_q[walk_pop_link] <= 1'b0;
    end
  end

  // Walk one chain at a time, issuing the next read straight from the response when possible
  assign walk_chase_hit = walk_state_q == WALK_CHASE && fmt_walk_rsp_page && chase_tag[0];
  assign walk_wants_page = walk_state_q == WALK_ISSUE ||
      (walk_chase_hit && !fmt_walk_rsp_chain_end);
  assign walk_next_page = (walk_state_q == WALK_ISSUE) ? walk_page_q : fmt_walk_rsp_next_page;
  assign walk_after_issue = (walk_pages_left_q == page_count_t'(1)) ? WALK_NEXT_CHAIN : WALK_CHASE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= WALK_NEXT_CHAIN;
    end else begin
      unique case (walk_state_q)
        WALK_NEXT_CHAIN: begin
          if (walk_take_chain && !fmt_walk_truncated && walk_chain_hits != '0) begin
            walk_state_q <= WALK_ISSUE;
          end
        end
        WALK_ISSUE: begin
          if (fmt_walk_page_issue) begin
            walk_state_q <= walk_after_issue;
          end
        end
        WALK_CHASE: begin
          if (walk_chase_hit) begin
            if (fmt_walk_rsp_chain_end) begin
              walk_state_q <= WALK_NEXT_CHAIN;
            end else if (fmt_walk_page_issue) begin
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
      if (fmt_walk_page_issue) begin
        walk_pages_left_q <= walk_pages_left_q - 1'b1;
      end
      if (walk_chase_hit) begin
        walk_page_q <= fmt_walk_rsp_next_page;
      end
    end
  end

  assign walk_fmt_page_valid = walk_wants_page;
  assign walk_fmt_page_link = walk_link_q;
  assign walk_fmt_page = walk_next_page;

  assign walk_fmt_chain_pop = walk_take_chain;
  assign walk_fmt_chain_link = walk_pop_link;
  assign walk_fmt_chain_hits = walk_chain_hits;
  assign walk_fmt_chain_bad = walk_chain_bad;

  // Queue one block per chain
  assign block_buf_push = walk_take_chain && !fmt_walk_truncated;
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
      .out_valid(walk_emit_block_valid),
      .out_ready(emit_walk_block_pop),
      .out_data(block_buf_out),
      .count(block_buf_count)
  );

  assign walk_emit_block_link = block_buf_out.link;
  assign walk_emit_block_hits = block_buf_out.hits;
  assign walk_emit_block_desc_bad = block_buf_out.desc_bad;
  assign walk_emit_chains_taken = walk_pop_mask_q == '0;

endmodule
