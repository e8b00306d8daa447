// Formatter chain walker

module bw_formatter_walk
  import bw_pkg::*;
  import bw_formatter_pkg::*;
#(
    parameter int unsigned PageBufDepth = 4,
    parameter int unsigned ChainBufDepth = 4,
    localparam int unsigned TagCountW = $clog2(PageBufDepth + 1),
    localparam int unsigned ChainCountW = $clog2(ChainBufDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Record
    input logic fmt_walk_truncated,
    input logic fmt_walk_pairs_done,

    // Chains in walk order, queued as their descriptor reads are issued
    input logic  fmt_walk_pair_push,
    input pair_t fmt_walk_pair,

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
    input logic fmt_walk_rsp_desc_corrected,
    output page_tag_t walk_fmt_rsp_tag,

    // Chain taken this cycle
    output logic walk_fmt_chain_pop,
    output link_t walk_fmt_chain_link,
    output logic [ChainHitsW-1:0] walk_fmt_chain_hits,
    output logic walk_fmt_chain_bad,
    output logic walk_fmt_chain_corrected,
    output logic walk_fmt_chain_last,

    // Block jobs
    output logic walk_emit_block_valid,
    output block_job_t walk_emit_block,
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
    logic desc_corrected;
    chain_desc_t chain;
  } chain_entry_t;

  // Chase tags
  page_tag_t chase_tag_in;
  page_tag_t chase_tag;
  logic chase_tag_valid;
  logic chase_tag_in_ready;
  logic [TagCountW-1:0] chase_tag_count;
  logic unused_buf_status;

  // Chains waiting for the walker
  logic pair_buf_valid;
  logic pair_buf_in_ready;
  pair_t pair_buf_out;
  logic [ChainCountW-1:0] pair_buf_count;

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
  logic [ChainHitsW-1:0] walk_hits_left_q;
  link_t walk_link_q;
  window_t walk_window_q;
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
  logic block_buf_push;
  logic block_buf_in_ready;
  logic [BlockCountW-1:0] block_buf_count;

  // Mark the page reads whose next pointer the walker waits for
  assign chase_tag_in.expects_next = walk_pages_left_q != page_count_t'(1);
  assign chase_tag_in.hits = (walk_hits_left_q > ChainHitsW'(HitsPerPage)) ?
      page_hits_t'(HitsPerPage) : page_hits_t'(walk_hits_left_q);
  assign chase_tag_in.link = walk_link_q;
  assign chase_tag_in.window = walk_window_q;

  bw_fifo #(
      .WIDTH($bits(page_tag_t)),
      .DEPTH(PageBufDepth)
  ) u_chase_tags (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fmt_walk_page_issue),
      .in_ready(chase_tag_in_ready),
      .in_data(chase_tag_in),
      .out_valid(chase_tag_valid),
      .out_ready(fmt_walk_rsp_page),
      .out_data(chase_tag),
      .count(chase_tag_count)
  );

  assign walk_fmt_rsp_tag = chase_tag;

  // The reservation counters of the lane already guarantee room in every buffer
  assign unused_buf_status = ^{
    chase_tag_valid,
    chase_tag_in_ready,
    chase_tag_count,
    pair_buf_in_ready,
    pair_buf_count,
    pair_buf_out.slot,
    chain_buf_in_ready,
    chain_buf_count,
    block_buf_count
  };

  // Chains in the order their descriptors return
  bw_fifo #(
      .WIDTH($bits(pair_t)),
      .DEPTH(ChainBufDepth)
  ) u_pair_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fmt_walk_pair_push),
      .in_ready(pair_buf_in_ready),
      .in_data(fmt_walk_pair),
      .out_valid(pair_buf_valid),
      .out_ready(walk_take_chain),
      .out_data(pair_buf_out),
      .count(pair_buf_count)
  );

  // Chain descriptor buffer
  assign chain_buf_in.desc_bad = fmt_walk_rsp_desc_bad;
  assign chain_buf_in.desc_corrected = fmt_walk_rsp_desc_corrected;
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
      .out_ready(walk_take_chain && pair_buf_out.has_chain),
      .out_data(chain_buf_out),
      .count(chain_buf_count)
  );

  // Take the next chain, and its descriptor when it has one
  assign walk_take_chain = walk_state_q == WALK_NEXT_CHAIN && pair_buf_valid &&
      (!pair_buf_out.has_chain || chain_buf_valid) && (fmt_walk_truncated || block_buf_in_ready);
  assign walk_chain_bad = pair_buf_out.has_chain && chain_buf_out.desc_bad;
  assign walk_chain_hits = (!pair_buf_out.has_chain || walk_chain_bad) ? '0 :
      chain_buf_out.chain.hits;

  // Pages follow from the hit count, every page but the last being full
  assign walk_chain_pages = page_count_t'((17'(walk_chain_hits) + 17'd15) >> 4);

  // Walk one chain at a time, issuing the next read straight from the response when possible
  assign walk_chase_hit = walk_state_q == WALK_CHASE && fmt_walk_rsp_page && chase_tag.expects_next;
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
      walk_hits_left_q <= '0;
      walk_link_q <= '0;
      walk_window_q <= '0;
    end else if (walk_take_chain) begin
      walk_page_q <= chain_buf_out.chain.head;
      walk_pages_left_q <= walk_chain_pages;
      walk_hits_left_q <= walk_chain_hits;
      walk_link_q <= pair_buf_out.link;
      walk_window_q <= pair_buf_out.window;
    end else begin
      if (fmt_walk_page_issue) begin
        walk_pages_left_q <= walk_pages_left_q - 1'b1;
        walk_hits_left_q  <= walk_hits_left_q - ChainHitsW'(chase_tag_in.hits);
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
  assign walk_fmt_chain_link = pair_buf_out.link;
  assign walk_fmt_chain_hits = walk_chain_hits;
  assign walk_fmt_chain_bad = walk_chain_bad;
  assign walk_fmt_chain_corrected = pair_buf_out.has_chain && chain_buf_out.desc_corrected;
  assign walk_fmt_chain_last = pair_buf_out.link_last;

  // Queue one block job per chain
  assign block_buf_push = walk_take_chain && !fmt_walk_truncated;
  assign block_buf_in.link = pair_buf_out.link;
  assign block_buf_in.hits = walk_chain_hits;
  assign block_buf_in.desc_bad = walk_chain_bad;
  assign block_buf_in.has_pages = walk_chain_hits != '0;
  assign block_buf_in.link_last = pair_buf_out.link_last;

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
      .out_data(walk_emit_block),
      .count(block_buf_count)
  );

  assign walk_emit_chains_taken = fmt_walk_pairs_done && !pair_buf_valid;

endmodule
