// Chain walker miter for the chase reset value

module equiv_miter
  import bw_pkg::*;
  import bw_formatter_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fmt_walk_is_event,
    input logic fmt_walk_pairs_done,
    input logic fmt_walk_pair_push,
    input pair_t fmt_walk_pair,
    input logic fmt_walk_page_issue,
    input logic fmt_walk_rsp_page,
    input logic fmt_walk_rsp_chain,
    input rd_rsp_t fmt_walk_rsp,
    input logic filter_walk_page_pop,
    input logic emit_walk_block_pop
);

  localparam int unsigned TagDepth = WalkChases;

  // Outputs of both copies
  typedef struct packed {
    logic page_valid;
    link_t page_link;
    page_t page;
    logic page_oldest;
    link_t rsp_link;
    logic chain_pop;
    link_t chain_link;
    logic [ChainHitsW-1:0] chain_hits;
    logic chain_bad;
    logic chain_corrected;
    logic chain_last;
    logic chain_drop;
    logic filter_valid;
    page_data_t filter_data;
    page_info_t filter_info;
    logic block_valid;
    block_job_t block;
    logic chains_taken;
  } walk_out_t;

  walk_out_t gold_out;
  walk_out_t gate_out;

  bw_formatter_walk gold (
      .clk(clk),
      .rst_n(rst_n),
      .fmt_walk_is_event(fmt_walk_is_event),
      .fmt_walk_pairs_done(fmt_walk_pairs_done),
      .fmt_walk_pair_push(fmt_walk_pair_push),
      .fmt_walk_pair(fmt_walk_pair),
      .walk_fmt_page_valid(gold_out.page_valid),
      .walk_fmt_page_link(gold_out.page_link),
      .walk_fmt_page(gold_out.page),
      .walk_fmt_page_oldest(gold_out.page_oldest),
      .fmt_walk_page_issue(fmt_walk_page_issue),
      .fmt_walk_rsp_page(fmt_walk_rsp_page),
      .fmt_walk_rsp_chain(fmt_walk_rsp_chain),
      .fmt_walk_rsp(fmt_walk_rsp),
      .walk_fmt_rsp_link(gold_out.rsp_link),
      .walk_fmt_chain_pop(gold_out.chain_pop),
      .walk_fmt_chain_link(gold_out.chain_link),
      .walk_fmt_chain_hits(gold_out.chain_hits),
      .walk_fmt_chain_bad(gold_out.chain_bad),
      .walk_fmt_chain_corrected(gold_out.chain_corrected),
      .walk_fmt_chain_last(gold_out.chain_last),
      .walk_fmt_chain_drop(gold_out.chain_drop),
      .walk_filter_page_valid(gold_out.filter_valid),
      .walk_filter_page_data(gold_out.filter_data),
      .walk_filter_page_info(gold_out.filter_info),
      .filter_walk_page_pop(filter_walk_page_pop),
      .walk_emit_block_valid(gold_out.block_valid),
      .walk_emit_block(gold_out.block),
      .emit_walk_block_pop(emit_walk_block_pop),
      .walk_emit_chains_taken(gold_out.chains_taken)
  );

  bw_formatter_walk_mutant gate (
      .clk(clk),
      .rst_n(rst_n),
      .fmt_walk_is_event(fmt_walk_is_event),
      .fmt_walk_pairs_done(fmt_walk_pairs_done),
      .fmt_walk_pair_push(fmt_walk_pair_push),
      .fmt_walk_pair(fmt_walk_pair),
      .walk_fmt_page_valid(gate_out.page_valid),
      .walk_fmt_page_link(gate_out.page_link),
      .walk_fmt_page(gate_out.page),
      .walk_fmt_page_oldest(gate_out.page_oldest),
      .fmt_walk_page_issue(fmt_walk_page_issue),
      .fmt_walk_rsp_page(fmt_walk_rsp_page),
      .fmt_walk_rsp_chain(fmt_walk_rsp_chain),
      .fmt_walk_rsp(fmt_walk_rsp),
      .walk_fmt_rsp_link(gate_out.rsp_link),
      .walk_fmt_chain_pop(gate_out.chain_pop),
      .walk_fmt_chain_link(gate_out.chain_link),
      .walk_fmt_chain_hits(gate_out.chain_hits),
      .walk_fmt_chain_bad(gate_out.chain_bad),
      .walk_fmt_chain_corrected(gate_out.chain_corrected),
      .walk_fmt_chain_last(gate_out.chain_last),
      .walk_fmt_chain_drop(gate_out.chain_drop),
      .walk_filter_page_valid(gate_out.filter_valid),
      .walk_filter_page_data(gate_out.filter_data),
      .walk_filter_page_info(gate_out.filter_info),
      .filter_walk_page_pop(filter_walk_page_pop),
      .walk_emit_block_valid(gate_out.block_valid),
      .walk_emit_block(gate_out.block),
      .emit_walk_block_pop(emit_walk_block_pop),
      .walk_emit_chains_taken(gate_out.chains_taken)
  );

  logic started_q = 1'b0;
  (* keep *) logic first_cycle;

  assign first_cycle = !started_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Drive the walker as the lane does. A page read is issued only while the walker offers one,
  // and a page response comes only for a read whose tag is queued.
  always_comb begin
    if (!started_q) assume (!rst_n);
    if (fmt_walk_page_issue) assume (gold_out.page_valid);
    if (fmt_walk_rsp_page) assume (gold.tag_valid);
  end

  // Compare every output where the lane reads it. The page number and link of a read are taken
  // only with its valid, and the link of a response only while its tag is queued.
  always_comb begin
    if (started_q && rst_n) begin
      assert (gold_out.page_valid == gate_out.page_valid);
      assert (!gold_out.page_valid || gold_out.page_link == gate_out.page_link);
      assert (!gold_out.page_valid || gold_out.page == gate_out.page);
      assert (gold_out.page_oldest == gate_out.page_oldest);
      assert (!gold.tag_valid || gold_out.rsp_link == gate_out.rsp_link);
      assert (gold_out.chain_pop == gate_out.chain_pop);
      assert (gold_out.chain_link == gate_out.chain_link);
      assert (gold_out.chain_hits == gate_out.chain_hits);
      assert (gold_out.chain_bad == gate_out.chain_bad);
      assert (gold_out.chain_corrected == gate_out.chain_corrected);
      assert (gold_out.chain_last == gate_out.chain_last);
      assert (gold_out.chain_drop == gate_out.chain_drop);
      assert (gold_out.filter_valid == gate_out.filter_valid);
      assert (gold_out.filter_data == gate_out.filter_data);
      assert (gold_out.filter_info == gate_out.filter_info);
      assert (gold_out.block_valid == gate_out.block_valid);
      assert (gold_out.block == gate_out.block);
      assert (gold_out.chains_taken == gate_out.chains_taken);
    end
  end

  // Mark each chase once it has been loaded from a chain since reset
  logic [WalkChases-1:0] loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= '0;
    end else if (gold.chase_alloc) begin
      loaded_q[gold.chase_tail_q] <= 1'b1;
    end
  end

  // Relate the copies for induction. A chase differs only until its first load, and only a
  // loaded chase is busy or has a read tag queued.
  for (genvar chase = 0; chase < WalkChases; chase++) begin : g_chase
    always_comb begin
      if (started_q) begin
        assert (!loaded_q[chase] || gold.chase_q[chase] == gate.chase_q[chase]);
        assert (!gold.chase_busy_q[chase] || loaded_q[chase]);
      end
    end
  end

  // The tag register loads in every cycle and reads an unloaded chase while no read is issued,
  // so the copies agree on it only after an issue, and on the queue's head only while a tag is
  // queued
  always_comb begin
    if (started_q) begin
      if (gold.tag_push_q) assert (gold.tag_push_data_q == gate.tag_push_data_q);
      if (gold.u_tags.count_q != '0) begin
        assert (gold.u_tags.g_head.head_q == gate.u_tags.g_head.head_q);
      end
    end
  end

  // Keep the tag queue's pointers consistent with its count, and its head register with the
  // oldest entry
  always_comb begin
    if (started_q) begin
      assert (gold.u_tags.count_q <= 4'(TagDepth));
      assert (gold.u_tags.wr_ptr_q == gold.u_tags.rd_ptr_q + gold.u_tags.count_q[2:0]);
      if (gold.u_tags.count_q != '0) begin
        assert (gold.u_tags.g_head.head_q == gold.u_tags.mem[gold.u_tags.rd_ptr_q]);
      end
    end
  end

  // Keep the skip stage's one-hot chase consistent with its number
  always_comb begin
    if (started_q) begin
      assert (gold.skip_onehot_q == (gold.skip_valid_q ? WalkChases'(1) << gold.skip_chase_q : '0));
    end
  end

  // Keep the one-hot copies of the oldest, next and tail chase consistent with their numbers
  always_comb begin
    if (started_q) begin
      assert (gold.head_onehot_q == WalkChases'(1) << gold.chase_head_q);
      assert (gold.next_onehot_q == WalkChases'(1) << gold.chase_next_q);
      assert (gold.chase_next_q == gold.chase_head_q + 1'b1);
      assert (gold.tail_onehot_q == WalkChases'(1) << gold.chase_tail_q);
    end
  end

  // A tag waiting to enter the queue belongs to a loaded chase too
  always_comb begin
    if (started_q && gold.tag_push_q) assert (loaded_q[gold.tag_push_data_q.chase]);
  end

  for (genvar entry = 0; entry < TagDepth; entry++) begin : g_tag
    page_tag_t tag;
    logic queued;

    assign tag = gold.u_tags.mem[gold.u_tags.rd_ptr_q+3'(entry)];
    assign queued = gold.u_tags.count_q > 4'(entry);

    always_comb begin
      if (started_q && queued) assert (loaded_q[tag.chase]);
    end
  end

endmodule
