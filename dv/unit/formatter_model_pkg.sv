// Uplink record model

package formatter_model_pkg;
  import bw_pkg::*;

  localparam logic [31:0] ModelPadItem = 32'hD000_0000;
  localparam logic [7:0] ModelFormatVersion = 8'h03;
  localparam int unsigned MaxEventSlices = 4;

  // Bitwise reflected CRC-32 over items, each taken byte [7:0] first
  function automatic logic [31:0] model_crc32(input logic [31:0] items[$]);
    logic [31:0] crc;
    logic [ 7:0] data_byte;
    crc = 32'hFFFF_FFFF;
    foreach (items[index]) begin
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        data_byte = items[index][8*byte_index+:8];
        crc = crc ^ {24'h000000, data_byte};
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          if (crc[0]) begin
            crc = (crc >> 1) ^ 32'hEDB8_8320;
          end else begin
            crc = crc >> 1;
          end
        end
      end
    end
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  // One covered slice as the slice table shows it
  typedef struct {
    tick_time_t start;
    slice_ticks_t ticks;
    link_mask_t chain_mask;
    mode_e mode;
  } model_view_t;

  // One dispatched record, its chains in the buffer model and its expected output
  class formatter_record;
    rec_t rec;

    // Slice as it is complete. An early record learns these from its final and done events.
    link_mask_t full_mask;
    rec_flags_t close_flags;
    link_mask_t close_dead;

    // Final and done events of an early record, as driven
    link_mask_t final_known;
    int final_pending[$];
    int handover_cycle;
    int last_final_cycle;
    bit done_driven;
    bit handed_over;

    // Block order seen on the uplink, and the chains the lane dropped
    int block_order[$];
    link_mask_t drop_seen;
    link_mask_t page_read_links;
    logic [BeatW-1:0] beats_received[$];

    // Covered slices, one for a slice record
    model_view_t views[$];

    // Chains, per covered slice and link
    logic [31:0] hit_words[MaxEventSlices][NumLinks][$];
    page_t pages[MaxEventSlices][NumLinks][$];
    page_data_t page_data[MaxEventSlices][NumLinks][$];
    logic [HitsPerPage/2-1:0] page_data_bad[MaxEventSlices][NumLinks][$];
    bit page_desc_bad[MaxEventSlices][NumLinks][$];
    bit page_corrected[MaxEventSlices][NumLinks][$];
    bit chain_bad[MaxEventSlices][NumLinks];
    bit chain_corrected[MaxEventSlices][NumLinks];

    // Expected output
    logic [BeatW-1:0] beats[$];
    link_mask_t poison_mask;
    link_mask_t bad_links;
    link_mask_t fixed_links;
    rec_flags_t final_flags;
    trunc_count_t trunc_reports[$];
    int pages_expected;
    int chains_expected;
    int kept_hits;

    // Progress seen by the testbench
    int beats_seen;
    int trunc_seen;
    bit last_beat_left_lane;
    bit done_seen;
    int lane;
    bit chain_read[MaxEventSlices][NumLinks];
    int first_block_cycle;
    int last_beat_cycle;
    int start_cycle;

    function new();
      full_mask = '0;
      close_flags = '0;
      close_dead = '0;
      final_known = '0;
      handover_cycle = -1;
      last_final_cycle = -1;
      done_driven = 0;
      handed_over = 0;
      drop_seen = '0;
      page_read_links = '0;
      beats_seen = 0;
      trunc_seen = 0;
      last_beat_left_lane = 0;
      done_seen = 0;
      lane = -1;
      poison_mask = '0;
      first_block_cycle = -1;
      last_beat_cycle = -1;
      start_cycle = -1;
      for (int slice = 0; slice < MaxEventSlices; slice++) begin
        for (int link = 0; link < NumLinks; link++) begin
          chain_bad[slice][link] = 0;
          chain_corrected[slice][link] = 0;
          chain_read[slice][link] = 0;
        end
      end
    endfunction

    // Index of the first page whose descriptor cannot be trusted, or -1
    function automatic int cut_page(int slice, int link);
      for (int index = 0; index < page_desc_bad[slice][link].size(); index++) begin
        if (page_desc_bad[slice][link][index]) begin
          return index;
        end
      end
      return -1;
    endfunction

    // Window bounds relative to a covered slice's start
    function automatic longint window_low(int slice);
      return longint'(rec.start) - longint'(views[slice].start);
    endfunction

    function automatic longint window_high(int slice);
      return longint'(rec.start) + longint'(rec.ticks) - longint'(views[slice].start);
    endfunction

    // A covered slice is walked for a link when it is triggered and holds the link's chain
    function automatic bit walks(int slice, int link);
      return rec.is_event && views[slice].mode == MODE_TRIGGERED &&
          views[slice].chain_mask[link] && rec.chain_mask[link];
    endfunction

    // Number of pages an event walk reads from one chain
    function automatic int event_pages_read(int slice, int link);
      longint high;
      high = window_high(slice);
      if (chain_bad[slice][link]) begin
        return 0;
      end
      for (int page = 0; page < pages[slice][link].size(); page++) begin
        if (page_desc_bad[slice][link][page] ||
            longint'(page_data[slice][link][page][30:19]) >= high) begin
          return page + 1;
        end
      end
      return pages[slice][link].size();
    endfunction

    // Note the errors of one page read
    function automatic void page_errors(int slice, int link, int page, ref bit block_bad);
      if (page_data_bad[slice][link][page] != '0 || page_desc_bad[slice][link][page]) begin
        bad_links[link] = 1'b1;
        block_bad = 1;
      end
      if (page_desc_bad[slice][link][page]) begin
        poison_mask[link] = 1'b1;
      end
      if (page_corrected[slice][link][page]) begin
        fixed_links[link] = 1'b1;
      end
    endfunction

    // Note the errors of one chain descriptor read
    function automatic void chain_errors(int slice, int link);
      if (chain_bad[slice][link]) begin
        bad_links[link]   = 1'b1;
        poison_mask[link] = 1'b1;
      end
      if (chain_corrected[slice][link]) begin
        fixed_links[link] = 1'b1;
      end
    endfunction

    // Kept hits, control item and pad of one event block
    function automatic int event_block(int link, ref logic [31:0] items[$]);
      bit chain_err;
      bit page_err;
      int kept;
      int read;
      longint low;
      longint high;
      logic [31:0] word;
      longint tick;
      int valid;

      chain_err = 0;
      page_err = 0;
      kept = 0;
      for (int slice = 0; slice < views.size(); slice++) begin
        if (!walks(slice, link)) begin
          continue;
        end
        chains_expected++;
        chain_errors(slice, link);
        if (chain_bad[slice][link]) begin
          chain_err = 1;
          continue;
        end
        low  = window_low(slice);
        high = window_high(slice);
        read = event_pages_read(slice, link);
        pages_expected += read;
        for (int page = 0; page < read; page++) begin
          page_errors(slice, link, page, page_err);
          valid = hit_words[slice][link].size() - page * HitsPerPage;
          valid = (valid > HitsPerPage) ? HitsPerPage : valid;
          for (int slot = 0; slot < valid; slot++) begin
            word = page_data[slice][link][page][32*slot+:32];
            tick = longint'(word[30:19]);
            if (tick >= low && tick < high) begin
              items.push_back({1'b0, tick_t'(tick - low), word[18:0]});
              kept++;
            end
          end
        end
      end
      items.push_back({
                      RecCodeLink,
                      1'b0,
                      chain_err,
                      page_err,
                      rec.dead_mask[link],
                      3'b000,
                      link_t'(link),
                      16'(kept)
                      });
      if (kept % 2 == 0) begin
        items.push_back(ModelPadItem);
      end
      kept_hits += kept;
      return kept;
    endfunction

    // Hits a slice chain's descriptor announces
    function automatic int chain_hits(int link);
      return chain_bad[0][link] ? 0 : hit_words[0][link].size();
    endfunction

    // Items of a slice block, control item and pad included
    function automatic int slice_block_items(int link);
      return chain_hits(link) + ((chain_hits(link) % 2 == 0) ? 2 : 1);
    endfunction

    // A chain read for its count only, its hits discarded with a truncated slice
    function automatic int slice_drop(int link);
      chains_expected++;
      chain_errors(0, link);
      trunc_reports.push_back('{link: link_t'(link), hits: 16'(chain_hits(link))});
      return chain_hits(link);
    endfunction

    // Control item, hits and pad of one slice block
    function automatic int slice_block(int link, ref logic [31:0] items[$]);
      int cut;
      int hits;
      int last_read_page;
      bit block_bad;

      chains_expected++;
      chain_errors(0, link);
      hits = chain_hits(link);
      items.push_back({RecCodeLink, 3'b000, 1'b0, 3'b000, link_t'(link), 16'(hits)});
      cut = chain_bad[0][link] ? -1 : cut_page(0, link);
      last_read_page = (cut >= 0) ? cut : pages[0][link].size() - 1;
      if (!chain_bad[0][link]) begin
        for (int page = 0; page <= last_read_page; page++) begin
          page_errors(0, link, page, block_bad);
          pages_expected++;
        end
      end
      for (int hit = 0; hit < hits; hit++) begin
        if (cut >= 0 && hit / HitsPerPage > cut) begin
          items.push_back(ModelPadItem);
        end else begin
          items.push_back(hit_words[0][link][hit]);
        end
      end
      if (hits % 2 == 0) begin
        items.push_back(ModelPadItem);
      end
      return hits;
    endfunction

    // Build the beats, done fields and truncation reports from the record format. A slice
    // record sends the blocks of block_order in that order and drops the chains in drop_seen.
    function automatic void build();
      logic [31:0] items[$];
      int total_hits;
      int block_count;
      link_mask_t block_links;
      link_mask_t dead_links;

      items.delete();
      trunc_reports.delete();
      beats.delete();
      poison_mask = '0;
      bad_links = '0;
      fixed_links = '0;
      total_hits = 0;
      block_count = 0;
      block_links = '0;
      pages_expected = 0;
      chains_expected = 0;
      kept_hits = 0;

      // Header
      items.push_back({RecCodeHeader, 3'h0, rec.is_event, ModelFormatVersion, rec.epoch});
      items.push_back(rec.slice_id);
      items.push_back(rec.start[31:0]);
      items.push_back({6'h00, rec.is_event ? rec.trigger_before : 10'h000, rec.start[47:32]});
      items.push_back({rec.mode, rec.uplinks, 7'h00, rec.ticks, rec.flags});
      items.push_back({8'h00, rec.link_mask});
      items.push_back({8'h00, rec.is_event ? rec.chain_mask : link_mask_t'(0)});
      items.push_back({8'h00, rec.is_event ? rec.dead_mask : link_mask_t'(0)});

      // Link blocks in ascending order for an event, in the order sent for a slice
      if (rec.is_event) begin
        for (int link = 0; link < NumLinks; link++) begin
          if (rec.chain_mask[link]) begin
            total_hits += event_block(link, items);
            block_count++;
          end
        end
        block_links = rec.chain_mask;
        dead_links  = rec.dead_mask;
      end else begin
        foreach (block_order[index]) begin
          total_hits += slice_block(block_order[index], items);
          block_links[block_order[index]] = 1'b1;
          block_count++;
        end
        for (int link = 0; link < NumLinks; link++) begin
          if (drop_seen[link]) begin
            total_hits += slice_drop(link);
          end
        end
        dead_links = close_dead;
      end

      // Trailer
      final_flags = rec.is_event ? rec.flags : close_flags;
      if (bad_links != '0) begin
        final_flags.ecc_uncorrectable = 1'b1;
      end
      if (fixed_links != '0) begin
        final_flags.ecc_corrected = 1'b1;
      end
      items.push_back({RecCodeTrailer, 20'h00000, final_flags});
      items.push_back(32'(total_hits));
      items.push_back({8'h00, bad_links});
      items.push_back({8'h00, fixed_links});
      items.push_back({8'h00, block_links});
      items.push_back({8'h00, dead_links});
      items.push_back({rec.epoch, 8'h00, 8'(block_count)});
      items.push_back(model_crc32(items));

      for (int index = 0; index < items.size(); index += 2) begin
        beats.push_back({items[index+1], items[index]});
      end
    endfunction

    // Blocks as a lane sends them when no chain is dropped: every chain, lowest link first,
    // or none for a slice truncated before its record started
    function automatic void plan_whole();
      block_order.delete();
      drop_seen = '0;
      if (!rec.is_event) begin
        for (int link = 0; link < NumLinks; link++) begin
          if (full_mask[link] && close_flags.truncated) begin
            drop_seen[link] = 1'b1;
          end else if (full_mask[link]) begin
            block_order.push_back(link);
          end
        end
      end
    endfunction

    // Read the block order from the items received, and check the blocks against the chains.
    // Returns an empty string when the order is consistent.
    function automatic string take_order();
      logic [31:0] items[$];
      link_mask_t sent;
      int position;
      int link;

      foreach (beats_received[index]) begin
        items.push_back(beats_received[index][31:0]);
        items.push_back(beats_received[index][63:32]);
      end
      block_order.delete();
      sent = '0;
      position = RecHeaderItems;
      while (position < items.size() && items[position][31:28] == RecCodeLink) begin
        link = int'(items[position][20:16]);
        if (link >= NumLinks || !full_mask[link] || sent[link] || drop_seen[link]) begin
          return $sformatf("block for link %0d not expected", link);
        end
        sent[link] = 1'b1;
        block_order.push_back(link);
        position += slice_block_items(link);
      end
      if ((sent | drop_seen) != full_mask) begin
        return $sformatf("links %h neither sent nor dropped", full_mask & ~(sent | drop_seen));
      end
      if (drop_seen != '0 && !close_flags.truncated) begin
        return $sformatf("links %h dropped from a slice that is not truncated", drop_seen);
      end
      if ((page_read_links & ~sent) != '0) begin
        return $sformatf("pages read for links %h that sent no block", page_read_links & ~sent);
      end
      return "";
    endfunction
  endclass

endpackage
