// Bit errors in the buffer read for event records

`timescale 1ps / 1ps

module tb_top_trig_ecc;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  localparam bit [31:0] FirstId = 32'd700;
  localparam int unsigned Before = 64;
  localparam int unsigned After = 64;
  localparam int unsigned Latency = 1500;

  typedef bit [31:0] item_queue_t[$];

  bw_trig_env  env;
  int unsigned lost;
  int unsigned extra;

  `include "bw_ecc_test.svh"

  function automatic int unsigned pages_of(int k, int unsigned link);
    return (link_hits(k, link).size() + 15) / 16;
  endfunction

  // Send hits on one link from a tick for a number of ticks and return the write log mark
  task automatic burst(int unsigned link, tb_time_t from, int unsigned ticks, output int mark);
    env.wait_until(from);
    mark = bw_adm_ram::page_writes.size();
    env.fe[link].quiet = 0;
    env.wait_ticks(ticks);
    env.fe[link].quiet = 1;
  endtask

  // Wait for slice k to close and its pages to land, then return the pages written since mark
  task automatic pages_since(int k, int mark, int unsigned expected, output page_queue_t pages);
    int unsigned waited;
    waited = 0;
    while (!env.model.run.close_cycle.exists(
        k
    ) && waited < 2000) begin
      env.wait_ticks(4);
      waited++;
    end
    env.wait_cycles(300);
    pages = pages_written_since(mark);
    $display("[%0d] tb_top_trig_ecc: slice %0d closed, %0d pages written: %p", env.clock.cycle,
             FirstId + k, pages.size(), pages);
    bw_report::check(
        pages.size() == expected, $sformatf(
        "slice %0d: %0d pages written, expected %0d", FirstId + k, pages.size(), expected));
  endtask

  function automatic bw_trigger trigger_at(tb_time_t trigger_time);
    foreach (env.events.triggers[i])
    if (env.events.triggers[i].trigger_time == trigger_time) return env.events.triggers[i];
    return null;
  endfunction

  // Send a trigger and wait for its event record
  task automatic trigger_event(tb_time_t trigger_time, output bw_trigger trigger);
    int unsigned waited;
    env.send_trigger(trigger_time);
    trigger = trigger_at(trigger_time);
    waited  = 0;
    while ((trigger == null || trigger.record == null) && waited < 3000) begin
      env.wait_ticks(2);
      waited++;
    end
    env.wait_cycles(40);
    bw_report::check(trigger != null && trigger.record != null, $sformatf(
                     "no event for the trigger at %0h", trigger_time));
    if (trigger != null && trigger.record != null)
      $display(
          "[%0d] tb_top_trig_ecc: event %0d for the trigger at %0h, slices %0d to %0d",
          env.clock.cycle,
          trigger.event_id,
          trigger_time,
          FirstId + trigger.first_slice,
          FirstId + trigger.last_slice
      );
  endtask

  // Hit items the specification puts in an event for one link's chain in slice k
  function automatic item_queue_t window_items(bw_trigger trigger, int k, int unsigned link,
                                               int first_page = 0, int end_page = 1 << 30);
    index_queue_t hits;
    item_queue_t  result;
    hits = link_hits(k, link);
    foreach (hits[i]) begin
      tb_hit_t hit;
      hit = env.model.hits[hits[i]];
      if (i / 16 < first_page || i / 16 >= end_page) continue;
      if (hit.tick_time < trigger.window_start || hit.tick_time > trigger.window_end) continue;
      result.push_back({1'b0, 12'(hit.tick_time - trigger.window_start), hit.payload});
    end
    return result;
  endfunction

  // Return the hit items and control item of a link's block in an event record
  function automatic bit find_block(bw_trigger trigger, int unsigned link, output item_queue_t hits,
                                    output bit [31:0] control);
    bw_record record;
    int position;
    int trailer;
    record = trigger.record;
    hits.delete();
    control = 0;
    if (record == null) return 0;
    trailer  = record.items.size() - TbTrailerItems;
    position = TbHeaderItems;
    while (position < trailer) begin
      int first;
      first = position;
      while (position < trailer && !record.items[position][31]) position++;
      if (position >= trailer) return 0;
      if (record.items[position][20:16] == link) begin
        for (int i = first; i < position; i++) hits.push_back(record.items[i]);
        control = record.items[position];
        return 1;
      end
      position++;
      if (position % 2 != 0) position++;
    end
    return 0;
  endfunction

  // Check an event's error report: T2, T3, flags 6 and 7 and one link's control bits [26:25]
  function automatic void check_report(bw_trigger trigger, int unsigned link, bit [1:0] bits,
                                       bit [23:0] t2, bit [23:0] t3, output item_queue_t hits);
    bw_record record;
    bit [31:0] control;
    int trailer;
    hits.delete();
    if (trigger == null || trigger.record == null) return;
    record  = trigger.record;
    trailer = record.items.size() - TbTrailerItems;
    bw_report::check(record.items[trailer+2] == {8'h0, t2} && record.items[trailer+3] == {8'h0, t3},
                     $sformatf(
                     "event %0d: T2 %08h T3 %08h, expected %06h and %06h",
                     trigger.event_id,
                     record.items[trailer+2],
                     record.items[trailer+3],
                     t2,
                     t3
                     ));
    bw_report::check(record.items[trailer][7:6] == {t2 != 0, t3 != 0} && record.items[4][7:6] == 0,
                     $sformatf(
                     "event %0d: H4 %08h T0 %08h, expected ECC flags %0b%0b",
                     trigger.event_id,
                     record.items[4],
                     record.items[trailer],
                     t2 != 0,
                     t3 != 0
                     ));
    if (!find_block(trigger, link, hits, control)) begin
      bw_report::error($sformatf("event %0d: no block for link %0d", trigger.event_id, link));
      return;
    end
    bw_report::check(control[26:25] == bits && control[27] == 0 && control[15:0] == hits.size(),
                     $sformatf(
                     "event %0d link %0d: control item %08h after %0d hits, expected bits [26:25] %02b",
                     trigger.event_id,
                     link,
                     control,
                     hits.size(),
                     bits
                     ));
    $display(
        "[%0d] tb_top_trig_ecc: event %0d link %0d: %0d hits, control item %08h, T2 %06h, T3 %06h",
        env.clock.cycle, trigger.event_id, link, hits.size(), control,
        record.items[trailer+2][23:0], record.items[trailer+3][23:0]);
  endfunction

  // Compare a block's hits with what was sent, item by item
  function automatic void check_hits(bw_trigger trigger, int unsigned link, item_queue_t seen,
                                     item_queue_t expected);
    bw_report::check(seen == expected, $sformatf(
                     "event %0d link %0d: %0d hit items, expected %0d, first differing at %0d",
                     trigger.event_id,
                     link,
                     seen.size(),
                     expected.size(),
                     first_difference(
                         seen, expected
                     )
                     ));
  endfunction

  function automatic int first_difference(item_queue_t seen, item_queue_t expected);
    foreach (seen[i]) if (i >= expected.size() || seen[i] != expected[i]) return i;
    return seen.size();
  endfunction

  // Wait until the horizon has passed slice k's end plus before, so that it has been released
  task automatic wait_release(int k);
    env.wait_until(slice_start(k + 1) + Before + Latency + 40);
    env.wait_cycles(600);
  endtask

  function automatic void check_reads(bw_ecc_fault fault, int unsigned expected, string label);
    bw_report::check(fault.reads == expected, $sformatf(
                     "%s: the event model counts %0d event reads of the error, expected %0d",
                     label,
                     fault.reads,
                     expected
                     ));
  endfunction

  initial begin
    page_queue_t pages;
    index_queue_t hits;
    item_queue_t expected;
    item_queue_t sent;
    bw_trigger first_event;
    bw_trigger second_event;
    bw_ecc_fault fault;
    tb_time_t first_tick;
    tb_time_t last_tick;
    tb_time_t page_tick;
    int mark;
    int k;
    int differing;
    bit refused;
    bit [31:0] used;
    bit [31:0] free;
    bit [31:0] value;

    env = new("tb_top_trig_ecc", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 1_500_000;
    env.events.debug_events = 20;
    env.start();
    check_probes();

    // Triggered from the start, two links with hits in chosen slices only
    stage_two_links();
    set.mode = 1'b1;
    set.trigger_before = Before;
    set.trigger_after = After;
    env.set_trigger_latency(Latency, refused);
    bw_report::check(!refused, "TRIGGER_LATENCY refused before the run");
    start_two_links(48'h0000_0B00_0000);

    // Correct one bit in a hit word that two overlapping events read
    k = env.model.slice_of(env.clock.now) + 2;
    burst(5, slice_start(k) + 8, 80, mark);
    pages_since(k, mark, 3, pages);
    bw_adm_ram::flip(pages[0], 0, 0, 5);
    fault = env.events.add_ecc_fault(k, 5, ECC_DATA_CORRECTED, 0);
    hits = link_hits(k, 5);
    first_tick = env.model.hits[hits[0]].tick_time;
    last_tick = env.model.hits[hits[hits.size()-1]].tick_time;
    bw_report::check(last_tick - first_tick < 120, "data, one bit: burst longer than a window");
    trigger_event((first_tick + last_tick) / 2 - 2, first_event);
    trigger_event((first_tick + last_tick) / 2 + 2, second_event);
    check_report(first_event, 5, 2'b00, 24'h0, 24'h00_0020, sent);
    check_hits(first_event, 5, sent, window_items(first_event, k, 5));
    check_report(second_event, 5, 2'b00, 24'h0, 24'h00_0020, sent);
    check_hits(second_event, 5, sent, window_items(second_event, k, 5));
    check_reads(fault, 2, "data, one bit");
    corrected += 2;
    check_registers("data, one bit, two events", lost, pages[0], 32'h08, extra);
    wait_release(k);
    check_registers("data, one bit, released", lost, pages[0], 32'h00, extra);

    // Detect two bits in the second page's hit word. The first event's walk stops at that
    // page, past its window, and still reads it.
    k = env.model.slice_of(env.clock.now) + 2;
    burst(9, slice_start(k) + 8, 80, mark);
    pages_since(k, mark, 3, pages);
    bw_adm_ram::flip(pages[1], 0, 0, 5);
    bw_adm_ram::flip(pages[1], 0, 0, 6);
    fault = env.events.add_ecc_fault(k, 9, ECC_DATA_UNCORRECTABLE, 1);
    hits = link_hits(k, 9);
    first_tick = env.model.hits[hits[0]].tick_time;
    last_tick = env.model.hits[hits[hits.size()-1]].tick_time;
    page_tick = env.model.hits[hits[16]].tick_time;
    trigger_event(page_tick - After - 1, first_event);
    trigger_event((first_tick + last_tick) / 2, second_event);
    check_report(first_event, 9, 2'b01, 24'h00_0200, 24'h0, sent);
    check_hits(first_event, 9, sent, window_items(first_event, k, 9));
    bw_report::check(sent.size() == 16, $sformatf(
                     "data, two bits: %0d hits before the damaged page, expected 16", sent.size()));
    check_report(second_event, 9, 2'b01, 24'h00_0200, 24'h0, sent);
    expected  = window_items(second_event, k, 9);
    differing = 0;
    bw_report::check(sent.size() == expected.size(), $sformatf(
                     "data, two bits: %0d hits, expected %0d", sent.size(), expected.size()));
    foreach (sent[i]) begin
      if (i >= expected.size() || sent[i] == expected[i]) continue;
      differing++;
      bw_report::check(i / 16 == 1 && $countones(sent[i] ^ expected[i]) <= 2, $sformatf(
                       "data, two bits: item %0d is %08h, expected %08h", i, sent[i], expected[i]));
    end
    bw_report::check(differing >= 1 && differing <= 2, $sformatf(
                     "data, two bits: %0d items differ, expected 1 or 2", differing));
    check_reads(fault, 2, "data, two bits");
    uncorrectable += 2;
    check_registers("data, two bits, two events", lost, pages[1], 32'h10, extra);
    wait_release(k);
    check_registers("data, two bits, released", lost, pages[1], 32'h00, extra);

    // Detect two bits in a page descriptor of an event that covers two slices. The link's
    // chains in both are kept from the free lists and counted as lost.
    k = env.model.slice_of(env.clock.now) + 2;
    burst(9, slice_start(k) + 168, 80, mark);
    pages_since(k, mark, 3, pages);
    burst(9, slice_start(k + 1) + 30, 20, mark);
    bw_adm_ram::flip(pages[1], 1, 0, 3);
    bw_adm_ram::flip(pages[1], 1, 0, 4);
    fault = env.events.add_ecc_fault(k, 9, ECC_PAGE_UNCORRECTABLE, 1);
    trigger_event(slice_start(k + 1) - 4, first_event);
    bw_report::check(
        first_event != null && first_event.first_slice == k && first_event.last_slice == k + 1,
        "descriptor, two bits: window not over two slices");
    check_report(first_event, 9, 2'b01, 24'h00_0200, 24'h0, sent);
    expected = window_items(first_event, k, 9, 0, 1);
    bw_report::check(expected.size() != 0,
                     "descriptor, two bits: no hit of the first page lies in the window");
    foreach (expected[i])
    bw_report::check(i < sent.size() && sent[i] == expected[i], $sformatf(
                     "descriptor, two bits: hit %0d of the first page missing or wrong", i));
    expected = window_items(first_event, k + 1, 9);
    bw_report::check(sent.size() >= expected.size() && expected.size() != 0, $sformatf(
                     "descriptor, two bits: %0d hits, fewer than the %0d of the next slice",
                     sent.size(),
                     expected.size()
                     ));
    foreach (expected[i])
    bw_report::check(sent[sent.size()-expected.size()+i] == expected[i], $sformatf(
                     "descriptor, two bits: hit %0d of the next slice wrong", i));
    check_reads(fault, 1, "descriptor, two bits");
    uncorrectable++;
    check_registers("descriptor, two bits, event", lost, pages[1], 32'h10, extra);
    wait_release(k + 1);
    lost += pages_of(k, 9) + pages_of(k + 1, 9);
    check_registers("descriptor, two bits, released", lost, pages[1], 32'h80, extra);

    // Correct one bit in the head field of a chain descriptor that two events read
    k = env.model.slice_of(env.clock.now) + 2;
    burst(5, slice_start(k) + 8, 80, mark);
    pages_since(k, mark, 3, pages);
    bw_chain_ram::flip((FirstId + k) % Slots, 5, 45);
    fault = env.events.add_ecc_fault(k, 5, ECC_CHAIN_CORRECTED);
    hits = link_hits(k, 5);
    first_tick = env.model.hits[hits[0]].tick_time;
    last_tick = env.model.hits[hits[hits.size()-1]].tick_time;
    trigger_event((first_tick + last_tick) / 2 - 2, first_event);
    trigger_event((first_tick + last_tick) / 2 + 2, second_event);
    check_report(first_event, 5, 2'b00, 24'h0, 24'h00_0020, sent);
    check_hits(first_event, 5, sent, window_items(first_event, k, 5));
    check_report(second_event, 5, 2'b00, 24'h0, 24'h00_0020, sent);
    check_hits(second_event, 5, sent, window_items(second_event, k, 5));
    check_reads(fault, 2, "chain descriptor, one bit");
    corrected += 2;
    check_registers("chain descriptor, one bit, two events", lost, pages[0], 32'h08, extra);
    wait_release(k);
    corrected++;
    check_registers("chain descriptor, one bit, released", lost, pages[0], 32'h08, extra);

    // Detect two bits outside the head field of a chain descriptor. The event leaves out
    // that chain's hits and keeps the link's other chain, which is lost. The bad chain
    // stays used, because its page count cannot be trusted.
    k = env.model.slice_of(env.clock.now) + 2;
    burst(9, slice_start(k) + 168, 80, mark);
    pages_since(k, mark, 3, pages);
    burst(9, slice_start(k + 1) + 30, 20, mark);
    burst(5, slice_start(k + 1) + 52, 20, mark);
    bw_chain_ram::flip((FirstId + k) % Slots, 9, 2);
    bw_chain_ram::flip((FirstId + k) % Slots, 9, 57);
    fault = env.events.add_ecc_fault(k, 9, ECC_CHAIN_UNCORRECTABLE);
    trigger_event(slice_start(k + 1) - 4, first_event);
    bw_report::check(
        first_event != null && first_event.first_slice == k && first_event.last_slice == k + 1,
        "chain descriptor, two bits: window not over two slices");
    check_report(first_event, 9, 2'b10, 24'h00_0200, 24'h0, sent);
    check_hits(first_event, 9, sent, window_items(first_event, k + 1, 9));
    bw_report::check(window_items(first_event, k, 9).size() != 0,
                     "chain descriptor, two bits: no hit of the bad chain lies in the window");
    check_report(first_event, 5, 2'b00, 24'h00_0200, 24'h0, sent);
    check_hits(first_event, 5, sent, window_items(first_event, k + 1, 5));
    check_reads(fault, 1, "chain descriptor, two bits");
    uncorrectable++;
    check_registers("chain descriptor, two bits, event", lost, pages[0], 32'h10, extra);
    wait_release(k + 1);
    uncorrectable++;
    lost += pages_of(k + 1, 9);
    stranded += pages_of(k, 9);
    check_registers("chain descriptor, two bits, released", lost, pages[0], 32'h90, extra);

    // Correct one bit in the head page's descriptor. A free-list chase may read it again
    // once the chain is released, so one more count is allowed from here on.
    k = env.model.slice_of(env.clock.now) + 2;
    burst(5, slice_start(k) + 8, 80, mark);
    pages_since(k, mark, 3, pages);
    bw_adm_ram::flip(pages[0], 1, 0, 3);
    fault = env.events.add_ecc_fault(k, 5, ECC_PAGE_CORRECTED, 0);
    hits = link_hits(k, 5);
    first_tick = env.model.hits[hits[0]].tick_time;
    last_tick = env.model.hits[hits[hits.size()-1]].tick_time;
    trigger_event((first_tick + last_tick) / 2, first_event);
    check_report(first_event, 5, 2'b00, 24'h0, 24'h00_0020, sent);
    check_hits(first_event, 5, sent, window_items(first_event, k, 5));
    check_reads(fault, 1, "descriptor, one bit");
    corrected++;
    check_registers("descriptor, one bit, event", lost, pages[0], 32'h08, extra);
    wait_release(k);
    extra = 1;
    env.rc.read(bw_adm_reg::EccCorrected, value);
    if (value == corrected + 1) begin
      corrected++;
      check_registers("descriptor, one bit, released and read by the free list", lost, pages[0],
                      32'h08, extra);
    end else check_registers("descriptor, one bit, released", lost, pages[0], 32'h00, extra);

    // A clean event afterwards reports no error
    k = env.model.slice_of(env.clock.now) + 2;
    burst(5, slice_start(k) + 8, 80, mark);
    pages_since(k, mark, 3, pages);
    hits = link_hits(k, 5);
    first_tick = env.model.hits[hits[0]].tick_time;
    last_tick = env.model.hits[hits[hits.size()-1]].tick_time;
    trigger_event((first_tick + last_tick) / 2, first_event);
    check_report(first_event, 5, 2'b00, 24'h0, 24'h0, sent);
    check_hits(first_event, 5, sent, window_items(first_event, k, 5));

    // Drain and check pages, hits and triggers
    env.quiesce_links();
    env.rc.run_stop();
    env.rc.wait_drained(2000);
    env.events.check_run_end();
    env.check_link_outcomes();
    env.check_trigger_counters();
    env.rc.read(bw_adm_reg::PagesUsed, used);
    env.rc.read(bw_adm_reg::PagesFree, free);
    env.rc.read(bw_adm_reg::PagesLost, value);
    bw_report::check(
        used + free + value == 8192 && used == ReadyQueuePages + stranded && value == lost,
        $sformatf(
        "pages used %0d + free %0d + lost %0d after the run, expected %0d used and %0d lost",
        used,
        free,
        value,
        ReadyQueuePages + stranded,
        lost
        ));
    env.finish();
  end
endmodule
