// Free pages and ready queue

module bw_buffer_mgr_free
  import bw_pkg::*;
#(
    parameter int unsigned NumLists = 4,
    parameter int unsigned Pages = NumPages,
    parameter int unsigned QueueDepth = ReadyQueueDepth,
    localparam int unsigned ListW = $clog2(NumLists),
    localparam int unsigned DescCodewordW = 39
) (
    input logic clk,
    input logic rst_n,

    // Ready queue
    output logic  [1:0] bm_pa_page_valid,
    output page_t [1:0] bm_pa_page,
    input  logic  [1:0] pa_bm_page_take,

    // Chase reads, one per list
    output logic  [NumLists-1:0] free_bank_chase_req_valid,
    output page_t [NumLists-1:0] free_bank_chase_req_page,
    input  logic  [NumLists-1:0] bank_free_chase_req_grant,

    // Chase results, one per bank
    input logic [NumBanks-1:0] bank_free_chase_rsp_valid,
    input logic [NumBanks-1:0][ListW-1:0] bank_free_chase_rsp_list,
    input page_desc_t [NumBanks-1:0] bank_free_chase_rsp_desc,
    input logic [NumBanks-1:0] bank_free_chase_rsp_uncorrectable,

    // Chains coming back from release
    input logic rel_free_valid,
    input page_t rel_free_head,
    input page_t rel_free_tail,
    input logic [ChainPagesW-1:0] rel_free_pages,
    input logic rel_free_poisoned,
    output logic free_rel_ready,

    // Give every page back
    input logic cfg_bm_restart,

    // Splice tail write
    output logic free_bank_splice_req_valid,
    output page_t free_bank_splice_req_page,
    output logic [DescCodewordW-1:0] free_bank_splice_req_desc,
    input logic bank_free_splice_req_grant,

    output occupancy_t free_mon_occupancy
);

  localparam int unsigned QueueW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned PushSources = NumLists + 2;
  localparam int unsigned PushCountW = $clog2(PushSources + 1);
  localparam int unsigned CountLowW = 4;
  localparam int unsigned CountHighW = PageCountW - CountLowW;
  localparam int unsigned Ranks = (PushSources < QueueDepth) ? PushSources : QueueDepth;
  localparam int unsigned ListPairs = NumLists / 2;

  typedef enum logic [1:0] {
    LIST_IDLE,
    LIST_CHASE_REQ,
    LIST_CHASE_WAIT,
    LIST_SPLICE
  } list_state_e;

  // Free lists
  list_state_e [NumLists-1:0] list_state_q;
  page_t [NumLists-1:0] list_head_q;
  page_count_t [NumLists-1:0] list_count_q;
  logic [ListW-1:0] chase_pointer_q;
  logic [ListW-1:0] splice_target_q;

  // Never-used pages
  page_count_t fresh_taken_q;
  page_count_t fresh_taken_next;
  page_count_t fresh_left;
  logic fresh_one_left_q;
  logic fresh_two_left_q;
  logic [PageW-1:0] fresh_next;
  page_t fresh_page0;
  page_t fresh_page1;

  // Ready queue
  page_t [QueueDepth-1:0] queue_page_q;
  logic [QueueW-1:0] queue_read_q;
  logic [QueueW-1:0] queue_write_q;
  logic [QueueCountW-1:0] queue_count_q;
  logic [1:0] head_valid_q;
  page_t [1:0] head_page_q;

  // Splice in progress
  logic splice_active_q;
  page_t splice_page_q;
  page_t splice_head_q;
  page_count_t splice_pages_q;
  logic [DescCodewordW-1:0] splice_desc_q;

  // Occupancy counts, each formed with and without the splice
  logic splice_grant_q;
  page_count_t used_plain_q;
  page_count_t used_splice_q;
  page_count_t used_count;
  page_count_t free_plain_q;
  page_count_t free_splice_q;
  page_count_t free_count;
  page_count_t lost_q;

  // Restart of the free pages
  logic restart_pending_q;
  logic restart;

  logic [NumLists-1:0] chase_rsp_valid;
  page_desc_t [NumLists-1:0] chase_rsp_desc;
  logic [NumLists-1:0] chase_rsp_bad;
  logic [NumLists-1:0] list_rsp_valid_q;
  page_desc_t [NumLists-1:0] list_rsp_desc_q;
  logic [NumLists-1:0] list_rsp_bad_q;
  logic [NumLists-1:0] list_pop;
  logic [NumLists-1:0] list_abandon;
  logic [NumLists-1:0] chase_candidate;
  logic [NumLists-1:0] chase_start;
  logic [QueueCountW-1:0] chases_open;
  logic [QueueCountW-1:0] queue_room;
  logic [QueueCountW-1:0] fresh_room;
  logic [QueueCountW-1:0] fresh_room_q;
  logic [QueueCountW-1:0] fresh_room_next;
  logic chase_reserve_next;
  logic fresh_room_one_q;
  logic fresh_room_two_q;
  logic chase_possible_next;
  logic chase_reserve_q;
  logic [1:0] fresh_push;

  logic splice_claim;
  logic splice_lock;
  logic rel_drop;
  page_desc_t splice_desc;
  logic [DescCodewordW-1:0] splice_codeword;

  logic [PushSources-1:0] push_valid;
  page_t [PushSources-1:0] push_page;
  logic [PushSources-1:0][PushCountW-1:0] push_offset;
  logic [PushCountW-1:0] push_count;
  logic [2:0] rsp_pops;
  logic [2:0] list_pops_q;
  logic [QueueCountW-1:0] queue_pushed;
  logic [2:0][QueueCountW-1:0] count_after;
  logic [2:1][QueueW-1:0] read_after;
  page_t [3:0] head_after;
  logic [PushSources-1:0] rank_listed;
  page_t [PushSources-1:0] rank_listed_page;
  page_t [QueueDepth-1:0] rank_page;

  page_count_t [ListPairs-1:0] pair_pages_q;
  page_count_t [ListPairs-1:0] pair_abandon_pages;
  page_count_t rsp_abandon_pages;
  page_count_t abandon_pages_q;
  page_count_t poison_pages;
  logic poison_release;
  logic [CountLowW+1:0] pops_low;
  logic [CountLowW+1:0] splice_low;
  logic [CountLowW+1:0] poison_low;
  logic [CountLowW+1:0] abandon_low;
  page_count_t [1:0] used_source;
  page_count_t [1:0] free_source;
  logic [1:0][1:0][2:0][CountLowW+1:0] used_low;
  logic [1:0][1:0][2:0][1:0] used_carry;
  logic [1:0][1:0][3:0][CountHighW-1:0] used_high;
  page_count_t [1:0][1:0][2:0] used_form;
  page_count_t [1:0] used_pick;
  logic [1:0][1:0][2:0][CountLowW+1:0] free_low;
  logic [1:0][1:0][3:0][CountHighW-1:0] free_high;
  page_count_t [1:0][1:0][2:0] free_form;
  page_count_t [1:0] free_pick;

  // Route chase results
  always_comb begin
    chase_rsp_valid = '0;
    chase_rsp_desc  = '0;
    chase_rsp_bad   = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int list = 0; list < NumLists; list++) begin
        if (bank_free_chase_rsp_valid[bank] && bank_free_chase_rsp_list[bank] == ListW'(list)) begin
          chase_rsp_valid[list] = 1'b1;
          chase_rsp_desc[list]  = bank_free_chase_rsp_desc[bank];
          chase_rsp_bad[list]   = bank_free_chase_rsp_uncorrectable[bank];
        end
      end
    end
  end

  // Register the results, so the bank's ECC decode ends at a flop and the ready queue and the
  // page counts start from one. A chase takes one cycle longer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_rsp_valid_q <= '0;
    end else begin
      list_rsp_valid_q <= chase_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int list = 0; list < NumLists; list++) begin
      if (chase_rsp_valid[list]) begin
        list_rsp_desc_q[list] <= chase_rsp_desc[list];
        list_rsp_bad_q[list]  <= chase_rsp_bad[list];
      end
    end
  end

  assign list_pop = list_rsp_valid_q & ~list_rsp_bad_q;
  assign list_abandon = list_rsp_valid_q & list_rsp_bad_q;

  // Reserve entries for chases
  always_comb begin
    chases_open = '0;
    for (int list = 0; list < NumLists; list++) begin
      if (list_state_q[list] == LIST_CHASE_REQ || list_state_q[list] == LIST_CHASE_WAIT) begin
        chases_open = chases_open + 1'b1;
      end
    end
  end

  assign queue_room = QueueCountW'(QueueDepth) - queue_count_q - chases_open;

  // Restart once chases and splice drain
  assign restart = restart_pending_q && chases_open == '0 && !splice_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_pending_q <= 1'b0;
    end else if (cfg_bm_restart) begin
      restart_pending_q <= 1'b1;
    end else if (restart) begin
      restart_pending_q <= 1'b0;
    end
  end

  // Lock the splice target
  assign splice_claim = rel_free_valid && !rel_free_poisoned && rel_free_pages != '0 &&
      !splice_active_q && !restart_pending_q;
  assign splice_lock = splice_claim && list_state_q[splice_target_q] == LIST_IDLE;

  always_comb begin
    for (int list = 0; list < NumLists; list++) begin
      chase_candidate[list] = list_state_q[list] == LIST_IDLE && list_count_q[list] != '0 &&
          !(splice_claim && splice_target_q == ListW'(list)) && !restart_pending_q;
    end
  end

  // Start one chase, round robin
  always_comb begin
    logic found;
    found = 1'b0;
    chase_start = '0;
    for (int step = 0; step < NumLists; step++) begin
      logic [ListW-1:0] list;
      list = chase_pointer_q + ListW'(step);
      if (!found && chase_candidate[list] && queue_room != '0) begin
        found = 1'b1;
        chase_start[list] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chase_pointer_q <= '0;
    end else if (chase_start != '0) begin
      chase_pointer_q <= chase_pointer_q + 1'b1;
    end
  end

  for (genvar list = 0; list < NumLists; list++) begin : g_chase_req
    assign free_bank_chase_req_valid[list] = list_state_q[list] == LIST_CHASE_REQ;
    assign free_bank_chase_req_page[list]  = list_head_q[list];
  end

  // Push never-used pages
  assign fresh_left = page_count_t'(Pages) - fresh_taken_q;

  // Keep an entry for a chase whenever a list could start one, even one that a splice claims this
  // cycle. The never-used pages then wait for neither the release nor the round robin, at the
  // cost of an entry left empty for a cycle. The reserve is formed from the lists' next state,
  // so the push and the page counts that it selects start from a flop.
  always_comb begin
    chase_possible_next = 1'b0;
    for (int list = 0; list < NumLists; list++) begin
      if (list_state_q[list] == LIST_IDLE && list_count_q[list] != '0 && !chase_start[list] &&
          !(splice_lock && splice_target_q == ListW'(list))) begin
        chase_possible_next = 1'b1;
      end
      if (list_state_q[list] == LIST_CHASE_WAIT && list_pop[list] &&
          list_count_q[list] != page_count_t'(1)) begin
        chase_possible_next = 1'b1;
      end
      if (list_state_q[list] == LIST_SPLICE && bank_free_splice_req_grant &&
          list_count_q[list] + splice_pages_q != '0) begin
        chase_possible_next = 1'b1;
      end
    end
  end

  assign chase_reserve_next = chase_possible_next && !restart && !cfg_bm_restart &&
      !restart_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chase_reserve_q <= 1'b0;
    end else begin
      chase_reserve_q <= chase_reserve_next;
    end
  end

  // Take the room for never-used pages from the previous cycle's queue, chases and pushes, so it
  // starts from a register. Takes and chase results of that cycle only add room, so the queue is
  // never overfilled, and the room they add is used a cycle later.
  assign fresh_room_next = restart ? '0 : queue_room - QueueCountW'(fresh_push) -
      QueueCountW'(queue_room != '0 && chase_reserve_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_room_q <= '0;
    end else begin
      fresh_room_q <= fresh_room_next;
    end
  end

  assign fresh_room = (fresh_room_q > QueueCountW'(chase_reserve_q)) ?
      fresh_room_q - QueueCountW'(chase_reserve_q) : '0;

  // Compare the room of the next cycle for either reserve, and let the late reserve pick, so the
  // push starts from these flags and not from the room's subtract.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_room_one_q <= 1'b0;
      fresh_room_two_q <= 1'b0;
    end else if (chase_reserve_next) begin
      fresh_room_one_q <= fresh_room_next > QueueCountW'(1);
      fresh_room_two_q <= fresh_room_next > QueueCountW'(2);
    end else begin
      fresh_room_one_q <= fresh_room_next != '0;
      fresh_room_two_q <= fresh_room_next > QueueCountW'(1);
    end
  end

  always_comb begin
    if (fresh_room_two_q && fresh_two_left_q) begin
      fresh_push = 2'd2;
    end else if (fresh_room_one_q && fresh_one_left_q) begin
      fresh_push = 2'd1;
    end else begin
      fresh_push = 2'd0;
    end
  end

  // Spread never-used pages
  assign fresh_next  = fresh_taken_q[PageW-1:0] + 1'b1;
  assign fresh_page0 = {fresh_taken_q[BankW-1:0], fresh_taken_q[PageW-1:BankW]};
  assign fresh_page1 = {fresh_next[BankW-1:0], fresh_next[PageW-1:BankW]};

  assign fresh_taken_next = restart ? '0 : fresh_taken_q + page_count_t'(fresh_push);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_taken_q <= '0;
    end else begin
      fresh_taken_q <= fresh_taken_next;
    end
  end

  // Compare the pages left on the next count, so the push and every select and write enable
  // behind it start from these flags instead of the counter's subtract.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_one_left_q <= Pages != 0;
      fresh_two_left_q <= Pages >= 2;
    end else begin
      fresh_one_left_q <= page_count_t'(Pages) - fresh_taken_next != '0;
      fresh_two_left_q <= page_count_t'(Pages) - fresh_taken_next >= page_count_t'(2);
    end
  end

  // Gather pushes, chase pops first
  always_comb begin
    for (int list = 0; list < NumLists; list++) begin
      push_valid[list] = list_pop[list];
      push_page[list]  = list_head_q[list];
    end
    push_valid[NumLists]   = fresh_push != 2'd0;
    push_page[NumLists]    = fresh_page0;
    push_valid[NumLists+1] = fresh_push == 2'd2;
    push_page[NumLists+1]  = fresh_page1;
  end

  always_comb begin
    logic [PushCountW-1:0] offset;
    offset = '0;
    for (int source = 0; source < PushSources; source++) begin
      push_offset[source] = offset;
      offset = offset + PushCountW'(push_valid[source]);
    end
    push_count = offset;
  end

  // Add the pushes first and let the takes, which arrive late, pick the result
  assign queue_pushed = queue_count_q + QueueCountW'(push_count);

  // Line the pushes up by rank. Never-used pages follow the chase pops, so the page at each
  // rank does not wait for the fresh push, and only the write enables count the pushes.
  always_comb begin
    rank_listed = '0;
    rank_listed_page = '0;
    for (int rank = 0; rank < PushSources; rank++) begin
      for (int list = 0; list < NumLists; list++) begin
        if (list_pop[list] && push_offset[list] == PushCountW'(rank)) begin
          rank_listed[rank] = 1'b1;
          rank_listed_page[rank] = rank_listed_page[rank] | push_page[list];
        end
      end
    end
  end

  always_comb begin
    rank_page = '0;
    for (int rank = 0; rank < Ranks; rank++) begin
      if (rank_listed[rank]) begin
        rank_page[rank] = rank_listed_page[rank];
      end else if (push_offset[NumLists] == PushCountW'(rank)) begin
        rank_page[rank] = push_page[NumLists];
      end else begin
        rank_page[rank] = push_page[NumLists+1];
      end
    end
  end

  // Write the ready queue
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      if (32'(QueueW'(QueueW'(entry) - queue_write_q)) < 32'(push_count)) begin
        queue_page_q[entry] <= rank_page[QueueW'(entry)-queue_write_q];
      end
    end
  end

  // Form the queue's next head for each number of pages taken. A page behind the stored ones
  // comes from this cycle's pushes.
  for (genvar taken = 0; taken < 3; taken++) begin : g_after
    assign count_after[taken] = queue_pushed - QueueCountW'(taken);
  end

  assign read_after[1] = queue_read_q + 1'b1;
  assign read_after[2] = queue_read_q + QueueW'(2);

  always_comb begin
    for (int offset = 0; offset < 4; offset++) begin
      if (QueueCountW'(offset) < queue_count_q) begin
        head_after[offset] = queue_page_q[queue_read_q+QueueW'(offset)];
      end else begin
        head_after[offset] = rank_page[QueueW'(offset)-QueueW'(queue_count_q)];
      end
    end
  end

  // Let the takes only select the next state. Page assembly sees the queue head every cycle
  // and a hit that finds no page truncates its slice, so a take cannot wait a cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
      head_valid_q  <= '0;
    end else if (restart) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
      head_valid_q  <= '0;
    end else begin
      queue_write_q <= queue_write_q + QueueW'(push_count);
      if (pa_bm_page_take[1]) begin
        queue_read_q  <= read_after[2];
        queue_count_q <= count_after[2];
        head_valid_q  <= {count_after[2] > QueueCountW'(1), count_after[2] != '0};
      end else if (pa_bm_page_take[0]) begin
        queue_read_q  <= read_after[1];
        queue_count_q <= count_after[1];
        head_valid_q  <= {count_after[1] > QueueCountW'(1), count_after[1] != '0};
      end else begin
        queue_count_q <= count_after[0];
        head_valid_q  <= {count_after[0] > QueueCountW'(1), count_after[0] != '0};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pa_bm_page_take[1]) begin
      head_page_q <= {head_after[3], head_after[2]};
    end else if (pa_bm_page_take[0]) begin
      head_page_q <= {head_after[2], head_after[1]};
    end else begin
      head_page_q <= {head_after[1], head_after[0]};
    end
  end

  assign bm_pa_page_valid = head_valid_q;
  assign bm_pa_page = head_page_q;

  // Build the splice descriptor
  always_comb begin
    splice_desc = '0;
    splice_desc.next_valid = list_count_q[splice_target_q] != '0;
    splice_desc.next_page = list_head_q[splice_target_q];
  end

  bw_secded32_enc u_splice_enc (
      .data_in     (splice_desc),
      .codeword_out(splice_codeword)
  );

  // Hold the list until the tail write lands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      splice_active_q <= 1'b0;
      splice_target_q <= '0;
    end else if (splice_lock) begin
      splice_active_q <= 1'b1;
    end else if (bank_free_splice_req_grant) begin
      splice_active_q <= 1'b0;
      splice_target_q <= splice_target_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (splice_lock) begin
      splice_page_q  <= rel_free_tail;
      splice_head_q  <= rel_free_head;
      splice_pages_q <= page_count_t'(rel_free_pages);
      splice_desc_q  <= splice_codeword;
    end
  end

  assign free_bank_splice_req_valid = splice_active_q;
  assign free_bank_splice_req_page = splice_page_q;
  assign free_bank_splice_req_desc = splice_desc_q;

  // Drop poisoned and empty chains
  assign rel_drop = rel_free_valid && (rel_free_poisoned || rel_free_pages == '0);
  assign free_rel_ready = rel_drop || bank_free_splice_req_grant;

  // Step each list
  for (genvar list = 0; list < NumLists; list++) begin : g_list
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        list_state_q[list] <= LIST_IDLE;
        list_head_q[list]  <= '0;
        list_count_q[list] <= '0;
      end else if (restart) begin
        list_state_q[list] <= LIST_IDLE;
        list_count_q[list] <= '0;
      end else begin
        unique case (list_state_q[list])
          LIST_IDLE: begin
            if (splice_lock && splice_target_q == ListW'(list)) begin
              list_state_q[list] <= LIST_SPLICE;
            end else if (chase_start[list]) begin
              list_state_q[list] <= LIST_CHASE_REQ;
            end
          end
          LIST_CHASE_REQ: begin
            if (bank_free_chase_req_grant[list]) begin
              list_state_q[list] <= LIST_CHASE_WAIT;
            end
          end
          LIST_CHASE_WAIT: begin
            if (list_abandon[list]) begin
              list_state_q[list] <= LIST_IDLE;
              list_count_q[list] <= '0;
            end else if (list_pop[list]) begin
              list_state_q[list] <= LIST_IDLE;
              list_head_q[list]  <= list_rsp_desc_q[list].next_page;
              list_count_q[list] <= list_count_q[list] - 1'b1;
            end
          end
          LIST_SPLICE: begin
            if (bank_free_splice_req_grant) begin
              list_state_q[list] <= LIST_IDLE;
              list_head_q[list]  <= splice_head_q;
              list_count_q[list] <= list_count_q[list] + splice_pages_q;
            end
          end
        endcase
      end
    end
  end

  if (NumLists % 2 != 0) begin : g_odd_lists
    $error("bw_buffer_mgr_free: NumLists must be even");
  end

  // Add the page counts of each pair of lists a cycle ahead. Lists under chase keep their counts
  // until their results are used, so the sum still holds when both results are bad.
  always_ff @(posedge clk) begin
    for (int pair = 0; pair < ListPairs; pair++) begin
      pair_pages_q[pair] <= list_count_q[2*pair] + list_count_q[2*pair+1];
    end
  end

  // Count the pops and abandoned pages of each chase result as it is registered, so the free
  // count starts from flops. The late error flags only select among counts and pair sums, and
  // the lists together never hold more than every page.
  always_comb begin
    rsp_pops = '0;
    for (int list = 0; list < NumLists; list++) begin
      if (chase_rsp_valid[list] && !chase_rsp_bad[list]) begin
        rsp_pops = rsp_pops + 1'b1;
      end
    end
  end

  always_comb begin
    rsp_abandon_pages = '0;
    for (int pair = 0; pair < ListPairs; pair++) begin
      logic low_bad;
      logic high_bad;
      low_bad  = chase_rsp_valid[2*pair] && chase_rsp_bad[2*pair];
      high_bad = chase_rsp_valid[2*pair+1] && chase_rsp_bad[2*pair+1];
      unique case ({
        high_bad, low_bad
      })
        2'b11:   pair_abandon_pages[pair] = pair_pages_q[pair];
        2'b10:   pair_abandon_pages[pair] = list_count_q[2*pair+1];
        2'b01:   pair_abandon_pages[pair] = list_count_q[2*pair];
        default: pair_abandon_pages[pair] = '0;
      endcase
      rsp_abandon_pages = rsp_abandon_pages + pair_abandon_pages[pair];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_pops_q <= '0;
      abandon_pages_q <= '0;
    end else begin
      list_pops_q <= rsp_pops;
      abandon_pages_q <= rsp_abandon_pages;
    end
  end

  assign poison_release = rel_free_valid && rel_free_poisoned;
  assign poison_pages = poison_release ? page_count_t'(rel_free_pages) : '0;

  // Form both counts from both stored forms, for every number of never-used pages pushed, with
  // and without the splice, so the grant flop, the fresh push and the late bank grant only
  // select. Each count is split at bit CountLowW and the upper part is formed for every carry out
  // of the lower one, from -2 to +1. The push then reaches only the short lower sum, because
  // behind a full-width sum it missed the clock.
  //
  // The spliced forms leave the poisoned release out. A bank grant comes only while a splice
  // holds the release head, and that head is never poisoned, so the late release valid reaches
  // only the plain forms.
  assign pops_low = (CountLowW + 2)'(list_pops_q);
  assign splice_low = (CountLowW + 2)'(splice_pages_q[CountLowW-1:0]);
  assign poison_low = (CountLowW + 2)'(poison_pages[CountLowW-1:0]);
  assign abandon_low = (CountLowW + 2)'(abandon_pages_q[CountLowW-1:0]);

  assign used_source = {used_splice_q, used_plain_q};
  assign free_source = {free_splice_q, free_plain_q};

  for (genvar source = 0; source < 2; source++) begin : g_count_source
    for (genvar spliced = 0; spliced < 2; spliced++) begin : g_count_spliced
      for (genvar carry = 0; carry < 4; carry++) begin : g_count_carry
        assign used_high[source][spliced][carry] = used_source[source][PageCountW-1:CountLowW] -
            (spliced ? splice_pages_q[PageCountW-1:CountLowW] : '0) -
            (spliced ? '0 : poison_pages[PageCountW-1:CountLowW]) +
            CountHighW'($signed(2'(carry)));
        assign free_high[source][spliced][carry] = free_source[source][PageCountW-1:CountLowW] +
            (spliced ? splice_pages_q[PageCountW-1:CountLowW] : '0) -
            abandon_pages_q[PageCountW-1:CountLowW] + CountHighW'($signed(2'(carry)));
      end

      for (genvar pushed = 0; pushed < 3; pushed++) begin : g_count_pushed
        assign used_low[source][spliced][pushed] =
            (CountLowW + 2)'(used_source[source][CountLowW-1:0]) + pops_low +
            (CountLowW + 2)'(pushed) - (spliced ? splice_low : '0) - (spliced ? '0 : poison_low);
        assign free_low[source][spliced][pushed] =
            (CountLowW + 2)'(free_source[source][CountLowW-1:0]) - pops_low - abandon_low +
            (spliced ? splice_low : '0) - (CountLowW + 2)'(pushed);
        assign used_carry[source][spliced][pushed] =
            used_low[source][spliced][pushed][CountLowW+:2];
        assign used_form[source][spliced][pushed] = {
          used_high[source][spliced][used_carry[source][spliced][pushed]],
          used_low[source][spliced][pushed][CountLowW-1:0]
        };
        assign free_form[source][spliced][pushed] = {
          free_high[source][spliced][free_low[source][spliced][pushed][CountLowW+:2]],
          free_low[source][spliced][pushed][CountLowW-1:0]
        };
      end
    end
  end

  // Pick by the push. It never exceeds two.
  always_comb begin
    for (int spliced = 0; spliced < 2; spliced++) begin
      case (fresh_push)
        2'd0: begin
          used_pick[spliced] = used_form[splice_grant_q][spliced][0];
          free_pick[spliced] = free_form[splice_grant_q][spliced][0];
        end
        2'd1: begin
          used_pick[spliced] = used_form[splice_grant_q][spliced][1];
          free_pick[spliced] = free_form[splice_grant_q][spliced][1];
        end
        default: begin
          used_pick[spliced] = used_form[splice_grant_q][spliced][2];
          free_pick[spliced] = free_form[splice_grant_q][spliced][2];
        end
      endcase
    end
  end

  // Register both forms and pick by the registered bank grant. The grant arrives late from the
  // bank arbiters, so it goes straight into a flop and selects in the next cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      splice_grant_q <= 1'b0;
      used_plain_q <= '0;
      used_splice_q <= '0;
      free_plain_q <= page_count_t'(Pages);
      free_splice_q <= page_count_t'(Pages);
      lost_q <= '0;
    end else if (restart) begin
      splice_grant_q <= 1'b0;
      used_plain_q <= '0;
      used_splice_q <= '0;
      free_plain_q <= page_count_t'(Pages);
      free_splice_q <= page_count_t'(Pages);
      lost_q <= '0;
    end else begin
      splice_grant_q <= bank_free_splice_req_grant;
      used_plain_q <= used_pick[0];
      used_splice_q <= used_pick[1];
      free_plain_q <= free_pick[0];
      free_splice_q <= free_pick[1];
      lost_q <= lost_q + abandon_pages_q + poison_pages;
    end
  end

  assign used_count = splice_grant_q ? used_splice_q : used_plain_q;
  assign free_count = splice_grant_q ? free_splice_q : free_plain_q;

  assign free_mon_occupancy.used = used_count;
  assign free_mon_occupancy.free = free_count;
  assign free_mon_occupancy.lost = lost_q;

endmodule
