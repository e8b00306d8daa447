// Free list page conservation harness

module bw_free_list_formal
  import bw_pkg::*;
#(
    parameter int unsigned Pages = 4,
    parameter int unsigned Lists = 2,
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned ReadLatency = 3,
    localparam int unsigned ListW = $clog2(Lists),
    localparam int unsigned IndexW = $clog2(Pages),
    localparam int unsigned RowIndexW = IndexW - BankW,
    localparam int unsigned QueueW = $clog2(QueueDepth),
    localparam int unsigned QueueCountW = $clog2(QueueDepth + 1),
    localparam int unsigned HeldW = IndexW + 1,
    localparam int unsigned DescCodewordW = 39
) (
    input logic clk,
    input logic rst_n,

    // Page takes and the chain each page joins
    input logic [1:0] env_take,
    input logic [1:0] env_take_chain,

    // Bank grants and read errors
    input logic [Lists-1:0] env_chase_grant,
    input logic env_splice_grant,
    input logic [Lists-1:0] env_chase_bad,

    // Chain release
    input logic env_release,
    input logic env_release_chain,
    input logic env_release_poisoned,

    // Free page restart at START
    input logic env_restart
);

  typedef logic [IndexW-1:0] index_t;
  typedef logic [HeldW-1:0] held_t;
  typedef logic [5:0] place_count_t;

  // Next pointers of every row, written by chain builds and splices
  logic [Pages-1:0] next_valid_q;
  page_t [Pages-1:0] next_page_q;

  // Chains built from taken pages, as page assembly does
  page_t [1:0] chain_head_q;
  page_t [1:0] chain_tail_q;
  held_t [1:0] chain_pages_q;

  // Chain on offer to the free lists
  logic release_valid_q;
  logic release_chain_q;
  logic release_poisoned_q;

  // Pages given up as lost
  logic [Pages-1:0] lost_q;

  // Chase reads in the bank pipeline, one per list
  logic [Lists-1:0][ReadLatency-1:0] read_valid_q;
  page_t [Lists-1:0][ReadLatency-1:0] read_page_q;
  page_desc_t [Lists-1:0][ReadLatency-1:0] read_desc_q;

  // Device under proof
  logic [1:0] bm_pa_page_valid;
  page_t [1:0] bm_pa_page;
  logic [Lists-1:0] free_bank_chase_req_valid;
  page_t [Lists-1:0] free_bank_chase_req_page;
  logic [NumBanks-1:0] bank_free_chase_rsp_valid;
  logic [NumBanks-1:0][ListW-1:0] bank_free_chase_rsp_list;
  page_desc_t [NumBanks-1:0] bank_free_chase_rsp_desc;
  logic [NumBanks-1:0] bank_free_chase_rsp_uncorrectable;
  logic rel_free_valid;
  page_t rel_free_head;
  page_t rel_free_tail;
  logic [ChainPagesW-1:0] rel_free_pages;
  logic free_rel_ready;
  logic free_bank_splice_req_valid;
  page_t free_bank_splice_req_page;
  logic [DescCodewordW-1:0] free_bank_splice_req_desc;
  occupancy_t free_mon_occupancy;

  bw_buffer_mgr_free #(
      .NumLists  (Lists),
      .Pages     (Pages),
      .QueueDepth(QueueDepth)
  ) u_free (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .bm_pa_page_valid                 (bm_pa_page_valid),
      .bm_pa_page                       (bm_pa_page),
      .pa_bm_page_take                  (env_take),
      .free_bank_chase_req_valid        (free_bank_chase_req_valid),
      .free_bank_chase_req_page         (free_bank_chase_req_page),
      .bank_free_chase_req_grant        (env_chase_grant),
      .bank_free_chase_rsp_valid        (bank_free_chase_rsp_valid),
      .bank_free_chase_rsp_list         (bank_free_chase_rsp_list),
      .bank_free_chase_rsp_desc         (bank_free_chase_rsp_desc),
      .bank_free_chase_rsp_uncorrectable(bank_free_chase_rsp_uncorrectable),
      .rel_free_valid                   (rel_free_valid),
      .rel_free_head                    (rel_free_head),
      .rel_free_tail                    (rel_free_tail),
      .rel_free_pages                   (rel_free_pages),
      .rel_free_poisoned                (release_poisoned_q),
      .free_rel_ready                   (free_rel_ready),
      .cfg_bm_restart                   (env_restart),
      .free_bank_splice_req_valid       (free_bank_splice_req_valid),
      .free_bank_splice_req_page        (free_bank_splice_req_page),
      .free_bank_splice_req_desc        (free_bank_splice_req_desc),
      .bank_free_splice_req_grant       (env_splice_grant),
      .free_mon_occupancy               (free_mon_occupancy)
  );

  // Page number to a dense index and back
  function automatic index_t index_of(page_t page);
    return IndexW'({page[RowW-1:0], page[PageW-1:RowW]});
  endfunction

  function automatic logic in_range(page_t page);
    return (page[RowW-1:0] >> RowIndexW) == '0;
  endfunction

  // Start in reset and stay out of it
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // Drive the ready queue only as page assembly does
  always_comb begin
    if (env_take[0]) assume (bm_pa_page_valid[0]);
    if (env_take[1]) assume (bm_pa_page_valid[1] && env_take[0]);
    for (int take = 0; take < 2; take++) begin
      if (env_take[take] && release_valid_q) assume (env_take_chain[take] != release_chain_q);
    end
  end

  // Pulse a restart only with no run going, as the configuration unit does. Every slice has
  // been released by then, and no page is taken or chain offered until the restart is done.
  logic restart_quiet;

  assign restart_quiet = env_restart || u_free.restart_pending_q;

  always_comb begin
    if (env_restart) assume (!release_valid_q);
    if (restart_quiet) assume (env_take == 2'b00 && !env_release);
  end

  // Grant only requests, one access per bank and cycle
  always_comb begin
    for (int list = 0; list < Lists; list++) begin
      if (env_chase_grant[list]) assume (free_bank_chase_req_valid[list]);
      if (env_chase_grant[list] && env_splice_grant) begin
        assume (free_bank_chase_req_page[list][PageW-1:RowW] !=
                free_bank_splice_req_page[PageW-1:RowW]);
      end
      for (int other = 0; other < list; other++) begin
        if (env_chase_grant[list] && env_chase_grant[other]) begin
          assume (free_bank_chase_req_page[list][PageW-1:RowW] !=
                  free_bank_chase_req_page[other][PageW-1:RowW]);
        end
      end
    end
    if (env_splice_grant) assume (free_bank_splice_req_valid);
  end

  // Offer a chain until the free lists take it
  assign rel_free_valid = release_valid_q;
  assign rel_free_head  = chain_head_q[release_chain_q];
  assign rel_free_tail  = chain_tail_q[release_chain_q];
  assign rel_free_pages = ChainPagesW'(chain_pages_q[release_chain_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_chain_q <= 1'b0;
      release_poisoned_q <= 1'b0;
    end else if (!release_valid_q) begin
      release_valid_q <= env_release;
      release_chain_q <= env_release_chain;
      release_poisoned_q <= env_release_poisoned;
    end else if (free_rel_ready) begin
      release_valid_q <= 1'b0;
    end
  end

  // Read a row at grant and answer after the bank latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
    end else begin
      for (int list = 0; list < Lists; list++) begin
        read_valid_q[list] <= {read_valid_q[list][ReadLatency-2:0], env_chase_grant[list]};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int list = 0; list < Lists; list++) begin
      page_desc_t desc;
      desc = '0;
      desc.next_valid = next_valid_q[index_of(free_bank_chase_req_page[list])];
      desc.next_page = next_page_q[index_of(free_bank_chase_req_page[list])];
      read_page_q[list] <= {read_page_q[list][ReadLatency-2:0], free_bank_chase_req_page[list]};
      read_desc_q[list] <= {read_desc_q[list][ReadLatency-2:0], desc};
    end
  end

  always_comb begin
    bank_free_chase_rsp_valid = '0;
    bank_free_chase_rsp_list = '0;
    bank_free_chase_rsp_desc = '0;
    bank_free_chase_rsp_uncorrectable = '0;
    for (int list = 0; list < Lists; list++) begin
      logic [BankW-1:0] bank;
      bank = read_page_q[list][ReadLatency-1][PageW-1:RowW];
      if (read_valid_q[list][ReadLatency-1]) begin
        bank_free_chase_rsp_valid[bank] = 1'b1;
        bank_free_chase_rsp_list[bank] = ListW'(list);
        bank_free_chase_rsp_desc[bank] = read_desc_q[list][ReadLatency-1];
        bank_free_chase_rsp_uncorrectable[bank] = env_chase_bad[list];
      end
    end
  end

  // Walk every list and chain, and count the places each page sits in
  logic [Lists-1:0][Pages-1:0] on_list;
  logic [1:0][Pages-1:0] on_chain;
  place_count_t [Pages-1:0] places;
  logic walks_in_range;
  logic walks_linked;
  logic chains_end_at_tail;

  always_comb begin
    places = '0;
    on_list = '0;
    on_chain = '0;
    walks_in_range = 1'b1;
    walks_linked = 1'b1;
    chains_end_at_tail = 1'b1;

    for (int page = 0; page < Pages; page++) begin
      if (page_count_t'(page) >= u_free.fresh_taken_q) begin
        places[page] = places[page] + 1'b1;
      end
      if (lost_q[page]) places[page] = places[page] + 1'b1;
    end

    for (int list = 0; list < Lists; list++) begin
      page_t page;
      page = u_free.list_head_q[list];
      for (int step = 0; step < Pages; step++) begin
        if (page_count_t'(step) < u_free.list_count_q[list]) begin
          if (!in_range(page)) walks_in_range = 1'b0;
          places[index_of(page)] = places[index_of(page)] + 1'b1;
          on_list[list][index_of(page)] = 1'b1;
          if (page_count_t'(step + 1) < u_free.list_count_q[list] && !next_valid_q[index_of(
                  page
              )]) begin
            walks_linked = 1'b0;
          end
          page = next_page_q[index_of(page)];
        end
      end
    end

    for (int chain = 0; chain < 2; chain++) begin
      page_t page;
      page = chain_head_q[chain];
      for (int step = 0; step < Pages; step++) begin
        if (held_t'(step) < chain_pages_q[chain]) begin
          if (!in_range(page)) walks_in_range = 1'b0;
          places[index_of(page)] = places[index_of(page)] + 1'b1;
          on_chain[chain][index_of(page)] = 1'b1;
          if (held_t'(step + 1) == chain_pages_q[chain] && page != chain_tail_q[chain]) begin
            chains_end_at_tail = 1'b0;
          end
          if (held_t'(step + 1) < chain_pages_q[chain] && !next_valid_q[index_of(page)]) begin
            walks_linked = 1'b0;
          end
          page = next_page_q[index_of(page)];
        end
      end
    end

    for (int entry = 0; entry < QueueDepth; entry++) begin
      page_t page;
      page = u_free.queue_page_q[u_free.queue_read_q+QueueW'(entry)];
      if (QueueCountW'(entry) < u_free.queue_count_q) begin
        if (!in_range(page)) walks_in_range = 1'b0;
        places[index_of(page)] = places[index_of(page)] + 1'b1;
      end
    end
  end

  // Build chains from taken pages and hand them back
  page_t [1:0] chain_head_d;
  page_t [1:0] chain_tail_d;
  held_t [1:0] chain_pages_d;
  logic [Pages-1:0] lost_d;
  logic [1:0] link_write;
  page_t [1:0] link_row;

  always_comb begin
    chain_head_d = chain_head_q;
    chain_tail_d = chain_tail_q;
    chain_pages_d = chain_pages_q;
    lost_d = lost_q;
    link_write = '0;
    link_row = '0;

    if (release_valid_q && free_rel_ready) begin
      if (release_poisoned_q) lost_d = lost_d | on_chain[release_chain_q];
      chain_pages_d[release_chain_q] = '0;
    end

    for (int list = 0; list < Lists; list++) begin
      if (u_free.list_abandon[list]) lost_d = lost_d | on_list[list];
    end

    for (int take = 0; take < 2; take++) begin
      if (env_take[take]) begin
        if (chain_pages_d[env_take_chain[take]] == '0) begin
          chain_head_d[env_take_chain[take]] = bm_pa_page[take];
        end else begin
          link_write[take] = 1'b1;
          link_row[take]   = chain_tail_d[env_take_chain[take]];
        end
        chain_tail_d[env_take_chain[take]]  = bm_pa_page[take];
        chain_pages_d[env_take_chain[take]] = chain_pages_d[env_take_chain[take]] + 1'b1;
      end
    end
  end

  // Forget chains still held at a restart, which are those stranded by a bad chain descriptor,
  // because no slice holds a page when it happens
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_pages_q <= '0;
      lost_q <= '0;
    end else if (u_free.restart) begin
      chain_pages_q <= '0;
      lost_q <= '0;
    end else begin
      chain_pages_q <= chain_pages_d;
      lost_q <= lost_d;
    end
  end

  always_ff @(posedge clk) begin
    chain_head_q <= chain_head_d;
    chain_tail_q <= chain_tail_d;
  end

  // Write next pointers of chain pages and the splice's tail row
  page_desc_t splice_desc;

  assign splice_desc = page_desc_t'(free_bank_splice_req_desc[31:0]);

  always_ff @(posedge clk) begin
    for (int take = 0; take < 2; take++) begin
      if (link_write[take]) begin
        next_valid_q[index_of(link_row[take])] <= 1'b1;
        next_page_q[index_of(link_row[take])]  <= bm_pa_page[take];
      end
    end
    if (env_splice_grant) begin
      next_valid_q[index_of(free_bank_splice_req_page)] <= splice_desc.next_valid;
      next_page_q[index_of(free_bank_splice_req_page)]  <= splice_desc.next_page;
    end
  end

  // Pages held outside the free lists
  held_t held;
  held_t lost_count;
  page_count_t listed;

  always_comb begin
    held = chain_pages_q[0] + chain_pages_q[1];
    lost_count = '0;
    listed = '0;
    for (int list = 0; list < Lists; list++) begin
      listed = listed + u_free.list_count_q[list];
    end
    for (int page = 0; page < Pages; page++) begin
      lost_count = lost_count + held_t'(lost_q[page]);
    end
  end

  // A take never hands out a page that is already held
  logic take_double;

  always_comb begin
    take_double = 1'b0;
    for (int take = 0; take < 2; take++) begin
      if (env_take[take] && (on_chain[0][index_of(
              bm_pa_page[take]
          )] || on_chain[1][index_of(
              bm_pa_page[take]
          )])) begin
        take_double = 1'b1;
      end
    end
    if (env_take == 2'b11 && bm_pa_page[0] == bm_pa_page[1]) take_double = 1'b1;
  end

  // Every page is in exactly one place
  logic every_page_once;

  always_comb begin
    every_page_once = 1'b1;
    for (int page = 0; page < Pages; page++) begin
      if (places[page] != place_count_t'(1)) every_page_once = 1'b0;
    end
  end

  // Free list state that the counts above rest on
  localparam logic [1:0] ListIdle = 2'd0;
  localparam logic [1:0] ListChaseRequest = 2'd1;
  localparam logic [1:0] ListChaseWait = 2'd2;
  localparam logic [1:0] ListSplice = 2'd3;

  logic lists_consistent;
  logic splice_consistent;
  logic reads_consistent;
  logic queue_consistent;
  logic head_consistent;
  logic fresh_room_consistent;
  logic restart_consistent;
  logic counts_ahead_consistent;

  always_comb begin
    lists_consistent  = 1'b1;
    reads_consistent  = 1'b1;
    splice_consistent = 1'b1;
    for (int list = 0; list < Lists; list++) begin
      logic [1:0] state;
      logic [2:0] reads;
      state = u_free.list_state_q[list];
      reads = '0;
      for (int stage = 0; stage < ReadLatency; stage++) begin
        if (read_valid_q[list][stage]) begin
          reads = reads + 1'b1;
          if (read_page_q[list][stage] != u_free.list_head_q[list] ||
              read_desc_q[list][stage].next_valid !=
              next_valid_q[index_of(
                  read_page_q[list][stage]
              )] || read_desc_q[list][stage].next_page != next_page_q[index_of(
                  read_page_q[list][stage]
              )]) begin
            reads_consistent = 1'b0;
          end
        end
      end
      if (u_free.list_rsp_valid_q[list]) begin
        reads = reads + 1'b1;
        if (u_free.list_rsp_desc_q[list].next_valid != next_valid_q[index_of(
                u_free.list_head_q[list]
            )] || u_free.list_rsp_desc_q[list].next_page != next_page_q[index_of(
                u_free.list_head_q[list]
            )]) begin
          reads_consistent = 1'b0;
        end
      end
      if (reads != 3'(state == ListChaseWait)) reads_consistent = 1'b0;
      if ((state == ListChaseRequest || state == ListChaseWait) &&
          u_free.list_count_q[list] == '0) begin
        lists_consistent = 1'b0;
      end
      if ((state == ListSplice) != (u_free.splice_active_q &&
                                    u_free.splice_target_q == ListW'(list))) begin
        splice_consistent = 1'b0;
      end
    end

    if (u_free.splice_active_q) begin
      page_desc_t desc;
      desc = page_desc_t'(u_free.splice_desc_q[31:0]);
      if (!release_valid_q || release_poisoned_q ||
          chain_pages_q[release_chain_q] == '0 ||
          u_free.splice_page_q != chain_tail_q[release_chain_q] ||
          u_free.splice_head_q != chain_head_q[release_chain_q] ||
          u_free.splice_pages_q != page_count_t'(chain_pages_q[release_chain_q]) ||
          u_free.list_state_q[u_free.splice_target_q] != ListSplice ||
          desc.next_valid != (u_free.list_count_q[u_free.splice_target_q] != '0) ||
          desc.next_page != u_free.list_head_q[u_free.splice_target_q] ||
          u_free.splice_desc_q != u_free.splice_codeword) begin
        splice_consistent = 1'b0;
      end
    end

    queue_consistent = u_free.queue_write_q == u_free.queue_read_q + QueueW'(u_free.queue_count_q) &&
        32'(u_free.queue_count_q) + 32'(u_free.chases_open) <= QueueDepth &&
        32'(u_free.fresh_taken_q) <= Pages &&
        u_free.fresh_one_left_q == (u_free.fresh_left != '0) &&
        u_free.fresh_two_left_q == (u_free.fresh_left >= page_count_t'(2)) &&
        u_free.fresh_room_one_q == (u_free.fresh_room != '0) &&
        u_free.fresh_room_two_q == (u_free.fresh_room >= QueueCountW'(2));

    // The registered head matches the queue it was taken from
    head_consistent = u_free.head_valid_q ==
        {u_free.queue_count_q > QueueCountW'(1), u_free.queue_count_q != '0};
    if (u_free.queue_count_q != '0 &&
        u_free.head_page_q[0] != u_free.queue_page_q[u_free.queue_read_q]) begin
      head_consistent = 1'b0;
    end
    if (u_free.queue_count_q > QueueCountW'(1) &&
        u_free.head_page_q[1] != u_free.queue_page_q[u_free.queue_read_q+1'b1]) begin
      head_consistent = 1'b0;
    end

    fresh_room_consistent = 32'(u_free.fresh_room_q) + 32'(u_free.queue_count_q) +
        32'(u_free.chases_open) <= QueueDepth;

    restart_consistent = !u_free.restart_pending_q || !release_valid_q;

    begin
      logic [2:0] pops;
      logic [PageCountW+2:0] abandoned;
      logic chase_possible;
      pops = '0;
      abandoned = '0;
      chase_possible = 1'b0;
      for (int list = 0; list < Lists; list++) begin
        pops = pops + 3'(u_free.list_pop[list]);
        if (u_free.list_abandon[list])
          abandoned = abandoned + (PageCountW + 3)'(u_free.list_count_q[list]);
        if (u_free.list_state_q[list] == ListIdle && u_free.list_count_q[list] != '0)
          chase_possible = 1'b1;
      end
      counts_ahead_consistent = u_free.list_pops_q == pops &&
          32'(u_free.abandon_pages_q) == 32'(abandoned) &&
          u_free.fresh_push != 2'd3 &&
          u_free.chase_reserve_q == (chase_possible && !u_free.restart_pending_q);
      for (int pair = 0; pair < Lists / 2; pair++) begin
        if (u_free.list_state_q[2*pair] inside {ListChaseRequest, ListChaseWait} &&
            u_free.list_state_q[2*pair+1] inside {ListChaseRequest, ListChaseWait} &&
            32'(u_free.pair_pages_q[pair]) !=
            32'(u_free.list_count_q[2*pair]) + 32'(u_free.list_count_q[2*pair+1])) begin
          counts_ahead_consistent = 1'b0;
        end
      end
    end
  end

  // Mark lists whose splice landed or whose head was popped in the last cycle, and the pages
  // that the last restart gave back
  logic [Lists-1:0] splice_landed_q;
  logic [Lists-1:0] popped_q;
  logic [Pages-1:0] returned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      splice_landed_q <= '0;
      popped_q <= '0;
      returned_q <= '0;
    end else begin
      if (u_free.restart) returned_q <= lost_q | on_chain[0] | on_chain[1];
      for (int list = 0; list < Lists; list++) begin
        splice_landed_q[list] <= env_splice_grant && u_free.splice_target_q == ListW'(list);
      end
      popped_q <= u_free.list_pop;
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      a_no_double_take : assert (!take_double);
      a_page_once : assert (every_page_once);
      a_in_range : assert (walks_in_range);
      a_lists_linked : assert (walks_linked);
      a_chains_end : assert (chains_end_at_tail);
      a_conservation :
      assert (32'(free_mon_occupancy.used) + 32'(free_mon_occupancy.free) +
              32'(free_mon_occupancy.lost) == Pages);
      a_free_count : assert (32'(free_mon_occupancy.free) == 32'(u_free.fresh_left) + 32'(listed));
      a_used_count : assert (32'(free_mon_occupancy.used) == 32'(held) + 32'(u_free.queue_count_q));
      a_lost_count : assert (32'(free_mon_occupancy.lost) == 32'(lost_count));
      a_lists_consistent : assert (lists_consistent);
      a_reads_consistent : assert (reads_consistent);
      a_splice_consistent : assert (splice_consistent);
      a_queue_consistent : assert (queue_consistent);
      a_head_consistent : assert (head_consistent);
      a_fresh_room_consistent : assert (fresh_room_consistent);
      a_restart_consistent : assert (restart_consistent);
      a_counts_ahead_consistent : assert (counts_ahead_consistent);
      c_page_reused : cover (u_free.list_pop != '0);
      c_splice_during_chase : cover (env_splice_grant && read_valid_q != '0);
      c_chase_after_splice : cover ((splice_landed_q & u_free.chase_start) != '0);
      c_splice_after_pop : cover (u_free.splice_lock && popped_q[u_free.splice_target_q]);
      c_restart_waits : cover (u_free.restart_pending_q && u_free.chases_open != '0);
      c_restart_returns : cover (u_free.restart && held != '0 && lost_count != '0);
      c_page_returned : cover (env_take[0] && returned_q[index_of(bm_pa_page[0])]);
    end
  end

endmodule
