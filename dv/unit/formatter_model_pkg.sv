// Uplink record model

package formatter_model_pkg;
  import bw_pkg::*;

  localparam logic [31:0] ModelPadItem = 32'hD000_0000;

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

  // One dispatched record, its chains in the buffer model and its expected output
  class formatter_record;
    rec_t rec;

    // Chains, per link
    logic [31:0] hit_words[NumLinks][$];
    page_t pages[NumLinks][$];
    page_data_t page_data[NumLinks][$];
    logic [HitsPerPage/2-1:0] page_data_bad[NumLinks][$];
    bit page_desc_bad[NumLinks][$];
    bit chain_bad[NumLinks];

    // Expected output
    logic [BeatW-1:0] beats[$];
    link_mask_t poison_mask;
    rec_flags_t final_flags;
    trunc_count_t trunc_reports[$];

    // Progress seen by the testbench
    int beats_seen;
    int trunc_seen;
    bit last_beat_left_lane;
    bit done_seen;
    int lane;
    bit chain_read[NumLinks];
    int first_block_cycle;
    int last_beat_cycle;

    function new();
      beats_seen = 0;
      trunc_seen = 0;
      last_beat_left_lane = 0;
      done_seen = 0;
      lane = -1;
      poison_mask = '0;
      first_block_cycle = -1;
      last_beat_cycle = -1;
      for (int link = 0; link < NumLinks; link++) begin
        chain_bad[link]  = 0;
        chain_read[link] = 0;
      end
    endfunction

    // Index of the first page whose descriptor cannot be trusted, or -1
    function automatic int cut_page(int link);
      for (int index = 0; index < page_desc_bad[link].size(); index++) begin
        if (page_desc_bad[link][index]) begin
          return index;
        end
      end
      return -1;
    endfunction

    // Build the beats, done fields and truncation reports from the record format
    function automatic void build();
      logic [31:0] items[$];
      logic [31:0] control;
      int total_hits;
      int block_count;
      bit ecc_bad;
      int cut;
      int hits;
      int last_read_page;

      items.delete();
      trunc_reports.delete();
      beats.delete();
      poison_mask = '0;
      ecc_bad = 0;
      total_hits = 0;
      block_count = 0;

      // Header
      items.push_back({RecCodeHeader, 4'h0, RecFormatVersion, rec.epoch});
      items.push_back(rec.slice_id);
      items.push_back(rec.start[31:0]);
      items.push_back({16'h0000, rec.start[47:32]});
      items.push_back({rec.mode, rec.uplinks, 7'h00, rec.ticks, rec.flags});
      items.push_back({8'h00, rec.link_mask});
      items.push_back({8'h00, rec.flags.truncated ? link_mask_t'(0) : rec.chain_mask});
      items.push_back({8'h00, rec.dead_mask});

      // Link blocks, or only counts for a truncated slice
      for (int link = 0; link < NumLinks; link++) begin
        if (!rec.chain_mask[link]) begin
          continue;
        end
        hits = chain_bad[link] ? 0 : hit_words[link].size();
        if (chain_bad[link]) begin
          poison_mask[link] = 1'b1;
          ecc_bad = 1;
        end
        total_hits += hits;
        if (rec.flags.truncated) begin
          trunc_reports.push_back('{link: link_t'(link), hits: 16'(hits)});
          continue;
        end

        block_count++;
        control = {
          RecCodeLink,
          1'b0,
          chain_bad[link],
          1'b0,
          rec.dead_mask[link],
          3'b000,
          link_t'(link),
          16'(hits)
        };
        items.push_back(control);
        cut = chain_bad[link] ? -1 : cut_page(link);
        last_read_page = (cut >= 0) ? cut : pages[link].size() - 1;
        if (cut >= 0) begin
          poison_mask[link] = 1'b1;
          ecc_bad = 1;
        end
        if (!chain_bad[link]) begin
          for (int page = 0; page <= last_read_page; page++) begin
            if (page_data_bad[link][page] != '0) begin
              ecc_bad = 1;
            end
          end
        end
        for (int hit = 0; hit < hits; hit++) begin
          if (cut >= 0 && hit / HitsPerPage > cut) begin
            items.push_back(ModelPadItem);
          end else begin
            items.push_back(hit_words[link][hit]);
          end
        end
        if (hits % 2 == 0) begin
          items.push_back(ModelPadItem);
        end
      end

      // Trailer
      final_flags = rec.flags;
      if (ecc_bad) begin
        final_flags.ecc_uncorrectable = 1'b1;
      end
      items.push_back({RecCodeTrailer, 12'h000, 8'h00, final_flags});
      items.push_back(32'(total_hits));
      items.push_back({rec.epoch, 8'h00, 8'(block_count)});
      items.push_back(model_crc32(items));

      for (int index = 0; index < items.size(); index += 2) begin
        beats.push_back({items[index+1], items[index]});
      end
    endfunction
  endclass

endpackage
