// Bit errors written into the page RAM, and their report in records and registers

`timescale 1ps / 1ps

module tb_top_ecc;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  localparam bit [31:0] FirstId = 32'd300;

  bw_env env;
  bw_adm_monitor adm;

  `include "bw_ecc_test.svh"

  // Send hits on one link inside slice k and return the pages written for them
  task automatic burst(int unsigned link, int k, output page_queue_t pages);
    int unsigned mark;
    while (env.clock.now < slice_start(k) + 8) env.wait_ticks(1);
    mark = bw_adm_ram::page_writes.size();
    env.fe[link].quiet = 0;
    env.wait_ticks(80);
    env.fe[link].quiet = 1;

    // Wait until the window has moved two slices past k
    while (env.clock.now < slice_start(k + 3) + 40) env.wait_ticks(4);
    pages = pages_written_since(mark);
    $display("[%0d] tb_top_ecc: slice %0d link %0d, %0d hits in %0d pages", env.clock.cycle,
             FirstId + k, link, link_hits(k, link).size(), pages.size());
    bw_report::check(pages.size() == 3, $sformatf(
                     "slice %0d: %0d pages written, expected 3", FirstId + k, pages.size()));
  endtask

  // Let slice k out and wait for its record
  task automatic emit(int k, output bw_adm_record record);
    int unsigned waited;
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
    waited = 0;
    while (!env.model.run.seen.exists(
        k
    ) && waited < 400) begin
      env.wait_ticks(4);
      waited++;
    end
    env.wait_cycles(20);
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 1;
    record = null;
    if (adm.record_of_slice.exists(k)) record = adm.records[adm.record_of_slice[k]];
    bw_report::check(env.model.run.seen.exists(k), $sformatf(
                     "slice %0d was not emitted", FirstId + k));
    bw_report::check(record != null, $sformatf("slice %0d has no format-3 record", FirstId + k));
  endtask

  // Check flags and trailer masks of one record
  function automatic void check_flags(bw_adm_record record, bit [7:0] flags, bit [23:0] t2,
                                      bit [23:0] t3);
    if (record == null) return;
    bw_report::check(record.well_formed, $sformatf("slice %0d: record not in format 3", record.id));
    bw_report::check(record.flags[7:6] == flags[7:6] && !record.flags[0], $sformatf(
                     "slice %0d: flags %02h, expected ECC bits %02h", record.id, record.flags, flags
                     ));
    bw_report::check(record.uncorrectable_links == t2 && record.corrected_links == t3, $sformatf(
                     "slice %0d: T2 %06h T3 %06h, expected %06h and %06h",
                     record.id,
                     record.uncorrectable_links,
                     record.corrected_links,
                     t2,
                     t3
                     ));
  endfunction

  // Find the control item of a link's block, past the header, or report its absence
  function automatic int find_block(bw_adm_record record, int unsigned link);
    int position;
    position = TbHeaderItems;
    while (position < record.items.size() - TbTrailerItems &&
           record.items[position][20:16] != link) begin
      position += 1 + record.items[position][15:0];
      if (position % 2 != 0) position++;
    end
    if (position >= record.items.size() - TbTrailerItems) begin
      bw_report::error($sformatf("slice %0d: no block for link %0d", record.id, link));
      return -1;
    end
    return position;
  endfunction

  // Check a block whose page errors could not be corrected. Items of the
  // faulty page may differ from the hits sent in up to two bits each; pad
  // items may stand in for hits from the faulty page on, and then to the end.
  function automatic void check_damaged_block(bw_adm_record record, int k, int unsigned link,
                                              int unsigned bad_page, bit descriptor);
    index_queue_t hits;
    int position;
    int count;
    int differing;
    bit padding;
    if (record == null || !record.well_formed) return;
    hits = link_hits(k, link);
    position = find_block(record, link);
    if (position < 0) return;
    count = record.items[position][15:0];
    bw_report::check(record.items[position][31:28] == 4'hC && count == hits.size(), $sformatf(
                     "slice %0d link %0d: control item %08h, expected %0d hits",
                     record.id,
                     link,
                     record.items[position],
                     hits.size()
                     ));
    bw_report::check(record.items[position][26:25] == 2'b00, $sformatf(
                     "slice %0d link %0d: control item %08h has error bits",
                     record.id,
                     link,
                     record.items[position]
                     ));
    bw_report::check(record.hit_total == hits.size(), $sformatf(
                     "slice %0d: T1 %0d, expected %0d", record.id, record.hit_total, hits.size()));
    differing = 0;
    padding   = 0;
    for (int i = 0; i < hits.size() && i < count; i++) begin
      tb_hit_t hit;
      bit [31:0] expected;
      bit [31:0] item;
      int page;
      hit = env.model.hits[hits[i]];
      expected = {1'b0, 12'(hit.tick_time - slice_start(k)), hit.payload};
      item = record.items[position+1+i];
      page = i / 16;
      env.model.hits[hits[i]].found = 1;
      if (descriptor) begin
        if (item == 32'hD000_0000 && page >= int'(bad_page)) padding = 1;
        else if (padding || item != expected || page > int'(bad_page))
          bw_report::error($sformatf(
                           "slice %0d link %0d item %0d: %08h, expected %08h%s",
                           record.id,
                           link,
                           i,
                           item,
                           expected,
                           page >= int'(bad_page) ? " or a pad" : ""
                           ));
      end else if (item != expected) begin
        differing++;
        if (page != int'(bad_page) || $countones(item ^ expected) > 2)
          bw_report::error(
              $sformatf(
              "slice %0d link %0d item %0d: %08h, expected %08h", record.id, link, i, item, expected
              ));
      end
    end
    if (descriptor)
      bw_report::check(padding, $sformatf(
                       "slice %0d link %0d: no pad after the bad descriptor", record.id, link));
    else
      bw_report::check(differing <= 2, $sformatf(
                       "slice %0d link %0d: %0d items differ", record.id, link, differing));
  endfunction

  // Check the block of a link whose chain descriptor was uncorrectable: a control item with no
  // hits and no error bits, then a pad. Its hits count as placed, because T2 reports them.
  function automatic void check_lost_block(bw_adm_record record, int k, int unsigned link);
    index_queue_t hits;
    int position;
    if (record == null || !record.well_formed) return;
    hits = link_hits(k, link);
    position = find_block(record, link);
    if (position < 0) return;
    bw_report::check(record.items[position] == {4'hC, 7'h00, 5'(link), 16'h0000}, $sformatf(
                     "slice %0d link %0d: control item %08h, expected an empty block",
                     record.id,
                     link,
                     record.items[position]
                     ));
    bw_report::check(record.items[position+1] == 32'hD000_0000, $sformatf(
                     "slice %0d link %0d: item %08h after the control item, expected a pad",
                     record.id,
                     link,
                     record.items[position+1]
                     ));
    bw_report::check(record.block_mask == 24'(1) << link && record.blocks == 1, $sformatf(
                     "slice %0d: T4 %06h with %0d blocks, expected link %0d alone",
                     record.id,
                     record.block_mask,
                     record.blocks,
                     link
                     ));
    bw_report::check(record.hit_total == 0, $sformatf(
                     "slice %0d: T1 %0d, expected 0", record.id, record.hit_total));
    $display("[%0d] tb_top_ecc: slice %0d link %0d sent as an empty block, %0d hits unreadable",
             env.clock.cycle, record.id, link, hits.size());
    foreach (hits[i]) env.model.hits[hits[i]].found = 1;
  endfunction

  // Poll an error counter until it reaches its expected value. The release engine reads a
  // chain descriptor some time after the record that read it.
  task automatic wait_counter(string label, bit [11:0] address, int unsigned expected);
    bit [31:0] value;
    int unsigned polls;
    polls = 0;
    env.rc.read(address, value);
    while (value < expected && polls < 80) begin
      env.wait_cycles(50);
      env.rc.read(address, value);
      polls++;
    end
    $display("[%0d] tb_top_ecc: %s counter at %0d after %0d polls", env.clock.cycle, label, value,
             polls);
  endtask

  initial begin
    page_queue_t pages;
    bw_adm_record record;
    bit [31:0] used;
    bit [31:0] free;
    bit [31:0] lost;
    bit [12:0] page_c;

    env = new("tb_top_ecc", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    env.watchdog_cycles = 2_000_000;
    env.scoreboard.unchecked_flags = 8'hC0;
    env.start();
    adm.start();
    check_probes();

    // Two links send steady hits in chosen slices only, and idles throughout
    stage_two_links();
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 1;
    start_two_links(48'h0000_0A00_0000);

    // Correct one bit in a hit data word
    burst(5, 2, pages);
    env.scoreboard.injected_corrected[2] = 24'h00_0020;
    bw_adm_ram::flip(pages[0], 0, 0, 5);
    emit(2, record);
    check_flags(record, 8'h40, 24'h0, 24'h00_0020);
    corrected++;
    check_registers("data, one bit", 0, pages[0], 32'h08);

    // Detect two bits in one hit data word
    burst(9, 6, pages);
    env.scoreboard.exempt[6] = 1;
    bw_adm_ram::flip(pages[1], 0, 0, 5);
    bw_adm_ram::flip(pages[1], 0, 0, 6);
    emit(6, record);
    check_flags(record, 8'h80, 24'h00_0200, 24'h0);
    check_damaged_block(record, 6, 9, 1, 0);
    uncorrectable++;
    check_registers("data, two bits", 0, pages[1], 32'h10);

    // Detect two bits in the middle page's descriptor, which loses the chain
    burst(9, 10, pages);
    env.scoreboard.exempt[10] = 1;
    bw_adm_ram::flip(pages[1], 1, 0, 3);
    bw_adm_ram::flip(pages[1], 1, 0, 4);
    emit(10, record);
    check_flags(record, 8'h80, 24'h00_0200, 24'h0);
    check_damaged_block(record, 10, 9, 1, 1);
    uncorrectable++;
    check_registers("descriptor, two bits", 3, pages[1], 32'h90);

    // Correct one bit in the head field of a chain descriptor. The lane and then the release
    // engine read it, and each read counts.
    burst(5, 14, pages);
    env.scoreboard.injected_corrected[14] = 24'h00_0020;
    bw_chain_ram::flip((FirstId + 14) % Slots, 5, 45);
    emit(14, record);
    check_flags(record, 8'h40, 24'h0, 24'h00_0020);
    corrected += 2;
    wait_counter("chain descriptor, one bit", bw_adm_reg::EccCorrected, corrected);
    check_registers("chain descriptor, one bit", 3, pages[0], 32'h08);

    // Detect two bits in a chain descriptor. The block is sent empty, and the chain is neither
    // spliced back nor counted as lost, so its three pages stay used.
    burst(9, 18, pages);
    env.scoreboard.exempt[18] = 1;
    bw_chain_ram::flip((FirstId + 18) % Slots, 9, 2);
    bw_chain_ram::flip((FirstId + 18) % Slots, 9, 57);
    emit(18, record);
    check_flags(record, 8'h80, 24'h00_0200, 24'h0);
    check_lost_block(record, 18, 9);
    uncorrectable += 2;
    stranded += pages.size();
    wait_counter("chain descriptor, two bits", bw_adm_reg::EccUncorrectable, uncorrectable);
    check_registers("chain descriptor, two bits", 3, pages[0], 32'h10);

    // Correct one bit in the head page's descriptor. A free-list chase may
    // read it again once the chain is released, so one more count is allowed.
    burst(5, 22, pages);
    env.scoreboard.injected_corrected[22] = 24'h00_0020;
    page_c = pages[0];
    bw_adm_ram::flip(page_c, 1, 0, 3);
    emit(22, record);
    check_flags(record, 8'h40, 24'h0, 24'h00_0020);
    corrected++;
    check_registers("descriptor, one bit", 3, page_c, 32'h08, 1);

    // A clean slice afterwards carries no error flags
    burst(5, 26, pages);
    emit(26, record);
    check_flags(record, 8'h00, 24'h0, 24'h0);

    // Drain and check the page count
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
    env.quiesce_links();
    env.rc.run_stop();
    env.rc.wait_drained(4000);
    for (int k = 0; k <= env.model.run.newest; k++)
    bw_report::check(env.model.run.seen.exists(k), $sformatf(
                     "slice %0d was never emitted", FirstId + k));
    env.rc.read(bw_adm_reg::PagesUsed, used);
    env.rc.read(bw_adm_reg::PagesFree, free);
    env.rc.read(bw_adm_reg::PagesLost, lost);
    bw_report::check(used + free + lost == 8192 && used == ReadyQueuePages + stranded, $sformatf(
                     "pages used %0d + free %0d + lost %0d after the run, expected %0d used",
                     used,
                     free,
                     lost,
                     ReadyQueuePages + stranded
                     ));

    // Start again. The stranded pages and the lost ones come back, and the run after it, at full
    // load on every link, loses no page.
    env.scoreboard.exempt.delete();
    env.scoreboard.injected_corrected.delete();
    set = tb_default_set();
    env.set_traffic(24'hFF_FFFF, 34.0, 1.0, 6.0, 1.0);
    env.set_skew(20, 1);
    begin
      bit accepted;
      int unsigned reason;
      env.rc.stage_set(set);
      env.rc.run_start(48'h0000_0B00_0000, FirstId + 1000, accepted, reason);
      bw_report::check(accepted, $sformatf("second START refused with reason %0d", reason));
    end
    env.rc.read(bw_adm_reg::PagesUsed, used);
    env.rc.read(bw_adm_reg::PagesFree, free);
    env.rc.read(bw_adm_reg::PagesLost, lost);
    $display("[%0d] tb_top_ecc: after START, pages used %0d, free %0d, lost %0d", env.clock.cycle,
             used, free, lost);
    bw_report::check(used == ReadyQueuePages && free == 8192 - ReadyQueuePages && lost == 0,
                     $sformatf("pages used %0d, free %0d, lost %0d after START", used, free, lost));
    env.start_links(48'h0000_0B00_0000);
    env.wait_ticks(30 * 256);
    env.stop_and_check(4000);
    env.check_no_loss();
    env.rc.read(bw_adm_reg::PagesUsed, used);
    env.rc.read(bw_adm_reg::PagesFree, free);
    env.rc.read(bw_adm_reg::PagesLost, lost);
    $display("[%0d] tb_top_ecc: after the second run, pages used %0d, free %0d, lost %0d",
             env.clock.cycle, used, free, lost);
    bw_report::check(used == ReadyQueuePages && free == 8192 - ReadyQueuePages && lost == 0,
                     $sformatf(
                     "pages used %0d, free %0d, lost %0d after the second run", used, free, lost));
    adm.check_final();
    env.finish();
  end
endmodule
