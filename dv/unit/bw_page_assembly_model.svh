// Page assembly model and write-path checks of the unit testbenches

// Ready queue
int page_pool[$];
page_t ready_queue[$];
bit staged[PoolPages];
bit written[PoolPages];
page_data_t page_data_mem[PoolPages];
page_desc_t page_desc_mem[PoolPages];
int slot_pages[NumSlots][$];

// Page assembly model
bit pa_active[NumLinks];
slot_t pa_slot[NumLinks];
int pa_fill[NumLinks];
bit pa_trunc[NumSlots];
rtr_item_t accepted_pa[$];
bit trunc_reported[NumSlots];
drop_e expected_pa_mon[NumLinks][$];
logic [31:0] expected_words[NumSlots][NumLinks][$];
bit chain_pending[NumSlots][NumLinks];
bit chain_written[NumSlots][NumLinks];
bit chain_reported[NumSlots][NumLinks];
int pages_reported[NumSlots];

// Forget the page reports of slices lost in a reset
always @(negedge rst_n) begin
  foreach (pages_reported[slot]) begin
    pages_reported[slot] = 0;
  end
end
slot_t flush_order[$];
bit expect_trunc_report[NumSlots][$];
slot_t last_trunc_slots[$];

// Totals
int count_pa_placed;
int count_pa_truncated;
int count_closes;
int trunc_then_same_slot;
int writes_seen;
int chains_seen;
int flushes_seen;

// Decide the items accepted in the previous cycle, in lane order, against the pages offered
// in this cycle
task automatic decide_page_assembly();
  int pages_offered;
  slot_t truncated_now[$];
  pages_offered = int'(bm_pa_page_valid[0]) + int'(bm_pa_page_valid[0] && bm_pa_page_valid[1]);
  while (accepted_pa.size() != 0) begin
    rtr_item_t item = accepted_pa.pop_front();
    int link = int'(item.link);

    if (item.kind == RTR_CLOSE) begin
      slot_t slot = item.slot;
      for (int other = 0; other < NumLinks; other++) begin
        if (pa_active[other] && pa_slot[other] == slot) pa_active[other] = 0;
      end
      expect_trunc_report[slot].push_back(pa_trunc[slot]);
      pa_trunc[slot] = 0;
      flush_order.push_back(slot);
      count_closes++;
      continue;
    end

    if (pa_active[link] && pa_slot[link] != item.slot) pa_active[link] = 0;

    if (item.kind == RTR_HIT) begin
      bit need_page = !pa_active[link] || pa_fill[link] == HitsPerPage;
      foreach (last_trunc_slots[index]) begin
        if (last_trunc_slots[index] == item.slot) trunc_then_same_slot++;
      end
      if (pa_trunc[item.slot]) begin
        expected_pa_mon[link].push_back(DROP_TRUNCATED);
      end else if (need_page && pages_offered == 0) begin
        pa_trunc[item.slot] = 1;
        truncated_now.push_back(item.slot);
        expected_pa_mon[link].push_back(DROP_TRUNCATED);
      end else begin
        if (need_page) pages_offered--;
        if (!pa_active[link]) begin
          check(!chain_pending[item.slot][link], $sformatf(
                "link %0d starts a second chain in slot %0d", link, item.slot));
          pa_active[link] = 1;
          pa_slot[link] = item.slot;
          pa_fill[link] = 0;
          chain_pending[item.slot][link] = 1;
        end
        if (pa_fill[link] == HitsPerPage) pa_fill[link] = 0;
        pa_fill[link]++;
        expected_words[item.slot][link].push_back({1'b0, item.tick, item.payload});
        expected_pa_mon[link].push_back(DROP_NONE);
      end
    end
  end
  last_trunc_slots = truncated_now;
endtask

task automatic check_pa_outcomes();
  for (int lane = 0; lane < 2; lane++) begin
    if (pa_mon_valid[lane]) begin
      int link = int'(pa_mon_event[lane].link);
      if (expected_pa_mon[link].size() == 0) begin
        fail($sformatf("page assembly outcome for link %0d with no hit outstanding", link));
      end else begin
        drop_e expected = expected_pa_mon[link].pop_front();
        check(pa_mon_event[lane].outcome == expected, $sformatf(
              "link %0d page assembly outcome %s, expected %s",
              link,
              pa_mon_event[lane].outcome.name(),
              expected.name()
              ));
        if (expected == DROP_NONE) count_pa_placed++;
        else count_pa_truncated++;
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
  int hits = 0;
  logic [31:0] words[$];

  for (int guard = 0; guard < PoolPages; guard++) begin
    page_desc_t desc;
    if (!staged[page] || !written[page]) begin
      fail($sformatf("chain %0d/%0d reaches page %0d, which was not written", slot, link, page));
      return;
    end
    desc = page_desc_mem[page];
    pages++;
    check(desc.hit_count >= 1 && desc.hit_count <= HitsPerPage, $sformatf(
          "page %0d holds %0d hits", page, desc.hit_count));
    for (int word = 0; word < int'(desc.hit_count); word++) begin
      logic [31:0] value = page_data_mem[page][word*HitWordW+:HitWordW];
      if (word == 0) begin
        check(desc.first_tick == value[30:19], $sformatf(
              "page %0d first tick %0d, first hit tick %0d", page, desc.first_tick, value[30:19]));
      end
      words.push_back(value);
      hits++;
    end
    slot_pages[slot].push_back(int'(page));
    if (!desc.next_valid) begin
      check(page == chain.tail, $sformatf(
            "chain %0d/%0d ends at %0d, tail %0d", slot, link, page, chain.tail));
      break;
    end
    check(desc.hit_count == HitsPerPage, $sformatf("page %0d is not full but has a next", page));
    page = desc.next_page;
  end

  check(pages == int'(chain.pages), $sformatf(
        "chain %0d/%0d has %0d pages, descriptor %0d", slot, link, pages, chain.pages));
  check(hits == int'(chain.hits), $sformatf(
        "chain %0d/%0d has %0d hits, descriptor %0d", slot, link, hits, chain.hits));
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

// A chain's last page and its descriptor come as one WR_LAST write

task automatic sink_page(wr_req_t request);
  check(staged[request.page], $sformatf("write to page %0d that was not taken", request.page));
  check(!written[request.page], $sformatf("page %0d written twice", request.page));
  check(request.desc.next_valid == (request.kind == WR_PAGE), $sformatf(
        "page %0d written as kind %0d with next flag %0d",
        request.page,
        request.kind,
        request.desc.next_valid
        ));
  written[request.page] = 1;
  page_data_mem[request.page] = request.data;
  page_desc_mem[request.page] = request.desc;
endtask

task automatic sink_write();
  wr_req_t request = pa_bm_wr;
  writes_seen++;
  case (request.kind)
    WR_PAGE: begin
      sink_page(request);
    end
    WR_LAST: begin
      sink_page(request);
      chains_seen++;
      check(!(pa_active[request.link] && pa_slot[request.link] == request.slot), $sformatf(
            "chain %0d/%0d written while it still grows", request.slot, request.link));
      check(chain_pending[request.slot][request.link], $sformatf(
            "chain %0d/%0d written with no hit placed", request.slot, request.link));
      check(!chain_written[request.slot][request.link], $sformatf(
            "chain %0d/%0d written twice", request.slot, request.link));
      chain_written[request.slot][request.link] = 1;
      walk_chain(request.slot, request.link, request.chain);
    end
    WR_FLUSH: begin
      slot_t slot = request.slot;
      flushes_seen++;
      check(flush_order.size() != 0, "flush with no close");
      if (flush_order.size() != 0) begin
        slot_t expected = flush_order.pop_front();
        check(expected == slot, $sformatf("flush of slot %0d, expected %0d", slot, expected));
      end
      for (int link = 0; link < NumLinks; link++) begin
        check(chain_pending[slot][link] == chain_written[slot][link], $sformatf(
              "slot %0d link %0d chain written %0d, expected %0d at flush",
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
      check(pages_reported[slot] == slot_pages[slot].size(), $sformatf(
            "slot %0d had %0d pages started reported, its chains hold %0d",
            slot,
            pages_reported[slot],
            slot_pages[slot].size()
            ));
      pages_reported[slot] = 0;
      for (int index = 0; index < slot_pages[slot].size(); index++) begin
        int page = slot_pages[slot][index];
        staged[page]  = 0;
        written[page] = 0;
        page_pool.push_back(page);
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
  for (int lane = 0; lane < 2; lane++) begin
    if (pa_st_page_valid[lane]) begin
      pages_reported[pa_st_page_slot[lane]]++;
    end
  end
  if (pa_st_trunc_valid) begin
    check(!trunc_reported[pa_st_trunc_slot], $sformatf(
          "slot %0d truncation reported twice", pa_st_trunc_slot));
    trunc_reported[pa_st_trunc_slot] = 1;
  end
endtask
