// Page assembly testbench

module tb_page_assembly;
  import bw_pkg::*;

  localparam int unsigned PoolPages = 512;
  localparam int unsigned ReadyDepth = ReadyQueueDepth;
  localparam int unsigned MaxOpen = 4;
  localparam int unsigned BusyLinks = 3;

  logic clk;
  logic rst_n;

  logic [1:0] rtr_pa_valid;
  rtr_item_t [1:0] rtr_pa_item;
  logic pa_rtr_ready;
  logic [1:0] bm_pa_page_valid;
  page_t [1:0] bm_pa_page;
  logic [1:0] pa_bm_page_take;
  logic pa_bm_wr_valid;
  wr_req_t pa_bm_wr;
  logic bm_pa_wr_ready;
  logic pa_st_chain_valid;
  slot_t pa_st_chain_slot;
  link_t pa_st_chain_link;
  logic pa_st_trunc_valid;
  slot_t pa_st_trunc_slot;
  logic [1:0] pa_mon_valid;
  hit_event_t [1:0] pa_mon_event;

  bw_page_assembly u_page_assembly (
      .clk(clk),
      .rst_n(rst_n),
      .rtr_pa_valid(rtr_pa_valid),
      .rtr_pa_item(rtr_pa_item),
      .pa_rtr_ready(pa_rtr_ready),
      .bm_pa_page_valid(bm_pa_page_valid),
      .bm_pa_page(bm_pa_page),
      .pa_bm_page_take(pa_bm_page_take),
      .pa_bm_wr_valid(pa_bm_wr_valid),
      .pa_bm_wr(pa_bm_wr),
      .bm_pa_wr_ready(bm_pa_wr_ready),
      .pa_st_chain_valid(pa_st_chain_valid),
      .pa_st_chain_slot(pa_st_chain_slot),
      .pa_st_chain_link(pa_st_chain_link),
      .pa_st_trunc_valid(pa_st_trunc_valid),
      .pa_st_trunc_slot(pa_st_trunc_slot),
      .pa_mon_valid(pa_mon_valid),
      .pa_mon_event(pa_mon_event)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  string test_name;
  longint unsigned cycle;
  int errors;
  int checks;

  // Stimulus settings
  int item_percent;
  int marker_percent;
  int close_percent;
  int offer_percent;
  int write_ready_percent;
  bit busy_links_only;
  bit draining;

  // Slices in flight, by slice number, oldest first
  int open_slices[$];
  int next_slice;
  int link_slice[NumLinks];

  // Ready queue
  int page_pool[$];
  page_t ready_queue[$];
  bit staged[PoolPages];
  bit written[PoolPages];
  page_data_t page_data_mem[PoolPages];
  page_desc_t page_desc_mem[PoolPages];
  int slot_pages[NumSlots][$];

  // Page assembly model
  rtr_item_t accepted[$];
  bit model_active[NumLinks];
  slot_t model_slot[NumLinks];
  int model_fill[NumLinks];
  bit model_trunc[NumSlots];
  bit trunc_reported[NumSlots];
  bit expect_trunc_report[NumSlots][$];
  drop_e expected_outcome[NumLinks][$];
  logic [31:0] expected_words[NumSlots][NumLinks][$];
  bit chain_pending[NumSlots][NumLinks];
  bit chain_written[NumSlots][NumLinks];
  bit chain_reported[NumSlots][NumLinks];
  slot_t flush_order[$];

  // Cases that the stage split must handle, and totals
  int last_links[$];
  slot_t last_trunc_slots[$];
  int back_to_back;
  int trunc_then_same_slot;
  int count_placed;
  int count_truncated;
  int count_flushes;
  int count_chains;

  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // Decide the items of the previous cycle against the pages offered now
  task automatic decide(int pages_offered);
    slot_t truncated_now[$];
    while (accepted.size() != 0) begin
      rtr_item_t item = accepted.pop_front();
      int link = int'(item.link);

      if (item.kind == RTR_CLOSE) begin
        for (int other = 0; other < NumLinks; other++) begin
          if (model_active[other] && model_slot[other] == item.slot) model_active[other] = 0;
        end
        expect_trunc_report[item.slot].push_back(model_trunc[item.slot]);
        model_trunc[item.slot] = 0;
        flush_order.push_back(item.slot);
        continue;
      end

      if (model_active[link] && model_slot[link] != item.slot) model_active[link] = 0;

      if (item.kind == RTR_HIT) begin
        bit need_page = !model_active[link] || model_fill[link] == HitsPerPage;
        foreach (last_trunc_slots[index]) begin
          if (last_trunc_slots[index] == item.slot) trunc_then_same_slot++;
        end
        if (model_trunc[item.slot]) begin
          expected_outcome[link].push_back(DROP_TRUNCATED);
        end else if (need_page && pages_offered == 0) begin
          model_trunc[item.slot] = 1;
          truncated_now.push_back(item.slot);
          expected_outcome[link].push_back(DROP_TRUNCATED);
        end else begin
          if (need_page) pages_offered--;
          if (!model_active[link]) begin
            model_active[link] = 1;
            model_slot[link] = item.slot;
            model_fill[link] = 0;
            chain_pending[item.slot][link] = 1;
          end
          if (model_fill[link] == HitsPerPage) model_fill[link] = 0;
          model_fill[link]++;
          expected_words[item.slot][link].push_back({1'b0, item.tick, item.payload});
          expected_outcome[link].push_back(DROP_NONE);
        end
      end
    end
    last_trunc_slots = truncated_now;
  endtask

  task automatic accept_items();
    int pages_offered;
    int links_now[$];
    pages_offered = int'(bm_pa_page_valid[0]) + int'(bm_pa_page_valid[0] && bm_pa_page_valid[1]);
    decide(pages_offered);
    if (!pa_rtr_ready) begin
      last_links.delete();
      return;
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (rtr_pa_valid[lane]) begin
        accepted.push_back(rtr_pa_item[lane]);
        if (rtr_pa_item[lane].kind != RTR_CLOSE) begin
          links_now.push_back(int'(rtr_pa_item[lane].link));
          foreach (last_links[index]) begin
            if (last_links[index] == int'(rtr_pa_item[lane].link)) back_to_back++;
          end
        end
      end
    end
    last_links = links_now;
  endtask

  task automatic check_outcomes();
    for (int lane = 0; lane < 2; lane++) begin
      if (pa_mon_valid[lane]) begin
        int link = int'(pa_mon_event[lane].link);
        if (expected_outcome[link].size() == 0) begin
          fail($sformatf("outcome for link %0d with no hit outstanding", link));
        end else begin
          drop_e expected = expected_outcome[link].pop_front();
          check(pa_mon_event[lane].outcome == expected, $sformatf(
                "link %0d outcome %s, expected %s",
                link,
                pa_mon_event[lane].outcome.name(),
                expected.name()
                ));
          if (expected == DROP_NONE) count_placed++;
          else count_truncated++;
        end
      end
    end
  endtask

  task automatic take_pages();
    int takes = int'(pa_bm_page_take[0]) + int'(pa_bm_page_take[1]);
    check(!pa_bm_page_take[1] || pa_bm_page_take[0], "take[1] without take[0]");
    check(!pa_bm_page_take[0] || bm_pa_page_valid[0], "take[0] with no page offered");
    check(!pa_bm_page_take[1] || bm_pa_page_valid[1], "take[1] with no page offered");
    for (int index = 0; index < takes && ready_queue.size() != 0; index++) begin
      page_t page = ready_queue.pop_front();
      check(!staged[page], $sformatf("page %0d handed out twice", page));
      staged[page]  = 1;
      written[page] = 0;
    end
  endtask

  // Follow a written chain through its pages and compare its hits with the placed ones
  task automatic walk_chain(slot_t slot, link_t link, chain_desc_t chain);
    page_t page = chain.head;
    int pages = 0;
    logic [31:0] words[$];
    for (int guard = 0; guard < PoolPages; guard++) begin
      page_desc_t desc;
      if (!staged[page] || !written[page]) begin
        fail($sformatf("chain %0d/%0d reaches page %0d, which was not written", slot, link, page));
        return;
      end
      desc = page_desc_mem[page];
      pages++;
      for (int word = 0; word < int'(desc.hit_count); word++) begin
        words.push_back(page_data_mem[page][word*HitWordW+:HitWordW]);
      end
      check(desc.first_tick == page_data_mem[page][30:19], $sformatf(
            "page %0d first tick %0d", page, desc.first_tick));
      slot_pages[slot].push_back(int'(page));
      if (!desc.next_valid) begin
        check(page == chain.tail, $sformatf("chain %0d/%0d ends before its tail", slot, link));
        break;
      end
      check(desc.hit_count == HitsPerPage, $sformatf("page %0d is not full but has a next", page));
      page = desc.next_page;
    end
    check(pages == int'(chain.pages), $sformatf(
          "chain %0d/%0d has %0d pages, descriptor %0d", slot, link, pages, chain.pages));
    check(words.size() == int'(chain.hits), $sformatf(
          "chain %0d/%0d has %0d hits, descriptor %0d", slot, link, words.size(), chain.hits));
    check(words.size() == expected_words[slot][link].size(), $sformatf(
          "chain %0d/%0d has %0d hits, %0d were placed",
          slot,
          link,
          words.size(),
          expected_words[slot][link].size()
          ));
    foreach (words[index]) begin
      if (index < expected_words[slot][link].size()) begin
        check(words[index] == expected_words[slot][link][index], $sformatf(
              "chain %0d/%0d hit %0d is %h, expected %h",
              slot,
              link,
              index,
              words[index],
              expected_words[slot][link][index]
              ));
      end
    end
    expected_words[slot][link].delete();
  endtask

  task automatic sink_write();
    wr_req_t request = pa_bm_wr;
    case (request.kind)
      WR_PAGE: begin
        check(staged[request.page], $sformatf("write to page %0d that was not taken",
                                              request.page));
        check(!written[request.page], $sformatf("page %0d written twice", request.page));
        written[request.page] = 1;
        page_data_mem[request.page] = request.data;
        page_desc_mem[request.page] = request.desc;
      end
      WR_CHAIN: begin
        count_chains++;
        check(chain_pending[request.slot][request.link], $sformatf(
              "chain %0d/%0d written with no hit placed", request.slot, request.link));
        check(!chain_written[request.slot][request.link], $sformatf(
              "chain %0d/%0d written twice", request.slot, request.link));
        chain_written[request.slot][request.link] = 1;
        walk_chain(request.slot, request.link, request.chain);
      end
      WR_FLUSH: begin
        slot_t slot = request.slot;
        count_flushes++;
        check(flush_order.size() != 0, "flush with no close");
        if (flush_order.size() != 0) begin
          slot_t expected = flush_order.pop_front();
          check(expected == slot, $sformatf("flush of slot %0d, expected %0d", slot, expected));
        end
        for (int link = 0; link < NumLinks; link++) begin
          check(chain_pending[slot][link] == chain_written[slot][link], $sformatf(
                "slot %0d link %0d chain written %0d at flush, expected %0d",
                slot,
                link,
                chain_written[slot][link],
                chain_pending[slot][link]
                ));
          check(chain_written[slot][link] == chain_reported[slot][link], $sformatf(
                "slot %0d link %0d chain reported %0d, written %0d",
                slot,
                link,
                chain_reported[slot][link],
                chain_written[slot][link]
                ));
          chain_pending[slot][link]  = 0;
          chain_written[slot][link]  = 0;
          chain_reported[slot][link] = 0;
        end
        if (expect_trunc_report[slot].size() != 0) begin
          bit expected_trunc = expect_trunc_report[slot].pop_front();
          check(trunc_reported[slot] == expected_trunc, $sformatf(
                "slot %0d truncation reported %0d, expected %0d",
                slot,
                trunc_reported[slot],
                expected_trunc
                ));
        end
        trunc_reported[slot] = 0;
        for (int index = 0; index < slot_pages[slot].size(); index++) begin
          staged[slot_pages[slot][index]]  = 0;
          written[slot_pages[slot][index]] = 0;
          page_pool.push_back(slot_pages[slot][index]);
        end
        slot_pages[slot].delete();
      end
      default: fail("unknown write kind");
    endcase
  endtask

  task automatic take_reports();
    if (pa_st_chain_valid) begin
      check(!chain_reported[pa_st_chain_slot][pa_st_chain_link], $sformatf(
            "chain %0d/%0d reported twice", pa_st_chain_slot, pa_st_chain_link));
      chain_reported[pa_st_chain_slot][pa_st_chain_link] = 1;
    end
    if (pa_st_trunc_valid) begin
      check(!trunc_reported[pa_st_trunc_slot], $sformatf(
            "slot %0d truncation reported twice", pa_st_trunc_slot));
      trunc_reported[pa_st_trunc_slot] = 1;
    end
  endtask

  // Pick a link for a new item. Most items come from a few links, so one link is often
  // accepted in consecutive cycles.
  function automatic int pick_link(int other);
    int link;
    do begin
      if (busy_links_only || $urandom_range(99) < 80) link = $urandom_range(BusyLinks - 1);
      else link = $urandom_range(NumLinks - 1);
    end while (link == other);
    return link;
  endfunction

  // Form an item of a link, which moves forward through the open slices and never goes back
  function automatic rtr_item_t make_item(int link);
    rtr_item_t item;
    int newest = open_slices[open_slices.size()-1];
    if (link_slice[link] < open_slices[0]) link_slice[link] = open_slices[0];
    if (link_slice[link] < newest && $urandom_range(99) < 10) link_slice[link]++;
    item.kind = ($urandom_range(99) < marker_percent) ? RTR_MARKER : RTR_HIT;
    item.link = link_t'(link);
    item.slot = slot_t'(link_slice[link] % NumSlots);
    item.tick = tick_t'($urandom);
    item.payload = payload_t'($urandom);
    return item;
  endfunction

  // Drive the next items once the present ones have been taken. A close token travels alone.
  task automatic drive_items();
    bit taken = pa_rtr_ready || rtr_pa_valid == '0;
    if (!taken) return;
    rtr_pa_valid <= '0;
    if (draining && open_slices.size() == 0) return;
    if ((draining || open_slices.size() > 1) && $urandom_range(99) < close_percent) begin
      rtr_item_t close_item = '0;
      close_item.kind = RTR_CLOSE;
      close_item.slot = slot_t'(open_slices[0] % NumSlots);
      void'(open_slices.pop_front());
      rtr_pa_valid <= 2'b01;
      rtr_pa_item[0] <= close_item;
      return;
    end
    if (!draining && open_slices.size() < MaxOpen) begin
      open_slices.push_back(next_slice);
      next_slice++;
    end
    if ($urandom_range(99) < item_percent) begin
      int first = pick_link(-1);
      rtr_pa_valid[0] <= 1'b1;
      rtr_pa_item[0] <= make_item(first);
      if ($urandom_range(99) < item_percent) begin
        rtr_pa_valid[1] <= 1'b1;
        rtr_pa_item[1] <= make_item(pick_link(first));
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      accept_items();
      take_pages();
      check_outcomes();
      take_reports();
      if (pa_bm_wr_valid && bm_pa_wr_ready) sink_write();
      drive_items();
      for (int index = 0; index < 2; index++) begin
        if (ready_queue.size() < ReadyDepth && page_pool.size() != 0) begin
          ready_queue.push_back(page_t'(page_pool.pop_front()));
        end
      end
    end
    cycle <= cycle + 1;
    bm_pa_page_valid[0] <= ready_queue.size() >= 1 && $urandom_range(99) < offer_percent;
    bm_pa_page_valid[1] <= ready_queue.size() >= 2 && $urandom_range(99) < offer_percent;
    bm_pa_page[0] <= (ready_queue.size() >= 1) ? ready_queue[0] : '0;
    bm_pa_page[1] <= (ready_queue.size() >= 2) ? ready_queue[1] : '0;
    bm_pa_wr_ready <= $urandom_range(99) < write_ready_percent;
  end

  task automatic run_phase(string name, int cycles);
    $display("[%0d] %s", cycle, name);
    repeat (cycles) @(negedge clk);
  endtask

  // Close every slice and let the last flush leave
  task automatic drain();
    $display("[%0d] drain: close every slice", cycle);
    item_percent = 0;
    close_percent = 100;
    draining = 1;
    for (int guard = 0; guard < 5000 && (open_slices.size() != 0 || flush_order.size() != 0 ||
                                         accepted.size() != 0); guard++) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    check(open_slices.size() == 0 && flush_order.size() == 0, "flushes still outstanding");
    for (int link = 0; link < NumLinks; link++) begin
      check(expected_outcome[link].size() == 0, $sformatf(
            "link %0d has %0d outcomes missing", link, expected_outcome[link].size()));
    end
    check(page_pool.size() + ready_queue.size() == PoolPages, $sformatf(
          "%0d pages not returned", PoolPages - page_pool.size() - ready_queue.size()));
  endtask

  initial begin
    if (!$value$plusargs("TEST_NAME=%s", test_name)) test_name = "tb_page_assembly";
    cycle = 0;
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    rtr_pa_valid = '0;
    rtr_pa_item = '0;
    bm_pa_page_valid = '0;
    bm_pa_page = '0;
    bm_pa_wr_ready = 1'b0;
    next_slice = 0;
    for (int link = 0; link < NumLinks; link++) link_slice[link] = 0;
    for (int page = 0; page < PoolPages; page++) page_pool.push_back(page);
    page_pool.shuffle();
    open_slices.push_back(next_slice);
    next_slice++;
    item_percent = 90;
    marker_percent = 10;
    close_percent = 1;
    offer_percent = 99;
    write_ready_percent = 90;
    busy_links_only = 1;
    draining = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    run_phase("three links, one link in consecutive cycles", 4000);
    offer_percent = 20;
    run_phase("three links, pages scarce", 3000);
    offer_percent = 99;
    write_ready_percent = 20;
    run_phase("three links, slow write path", 3000);
    busy_links_only = 0;
    write_ready_percent = 70;
    offer_percent = 90;
    close_percent = 3;
    run_phase("all links, frequent closes", 6000);
    drain();

    $display("page assembly: %0d placed, %0d truncated, %0d chains, %0d flushes", count_placed,
             count_truncated, count_chains, count_flushes);
    $display("one link in consecutive cycles %0d times, same slot after a truncation %0d times",
             back_to_back, trunc_then_same_slot);
    check(back_to_back > 1000, "too few items of one link in consecutive cycles");
    check(trunc_then_same_slot > 10, "too few hits of a slot right after its truncation");
    check(count_truncated > 0 && count_placed > 0, "an outcome never occurred");
    errors += int'(bw_sva_pkg::failures);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $fatal(1, "TEST FAILED: %s", test_name);
    end
    $finish;
  end

endmodule
