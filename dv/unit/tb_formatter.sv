// Formatter lanes and uplink scheduler testbench

module tb_formatter;
  import bw_pkg::*;
  import formatter_model_pkg::*;

  localparam int unsigned MaxXoffBeats = 3;
  localparam int unsigned DrainTimeout = 400000;

  logic clk;
  logic rst_n;

  // Record source
  logic st_us_rec_valid;
  rec_t st_us_rec;
  logic us_st_rec_ready;

  // Scheduler and lanes
  logic [NumUplinks-1:0] us_fmt_start_valid;
  rec_t us_fmt_rec;
  logic [NumUplinks-1:0] fmt_us_idle;
  logic [NumUplinks-1:0] fmt_us_tvalid;
  logic [NumUplinks-1:0][BeatW-1:0] fmt_us_tdata;
  logic [NumUplinks-1:0] fmt_us_tlast;
  logic [NumUplinks-1:0] us_fmt_tready;

  // Buffer read ports
  logic [NumUplinks-1:0] fmt_bm_req_valid;
  rd_req_t [NumUplinks-1:0] fmt_bm_req;
  logic [NumUplinks-1:0] bm_fmt_req_ready;
  logic [NumUplinks-1:0] bm_fmt_rsp_valid;
  rd_rsp_t [NumUplinks-1:0] bm_fmt_rsp;

  // Completion
  logic [NumUplinks-1:0] fmt_st_done_valid;
  lane_done_t [NumUplinks-1:0] fmt_st_done;
  logic [NumUplinks-1:0] fmt_mon_trunc_valid;
  trunc_count_t [NumUplinks-1:0] fmt_mon_trunc;

  // Chain final and slice done broadcasts
  logic bm_fmt_final_valid;
  chain_final_t bm_fmt_final;
  logic st_fmt_done_valid;
  slice_done_t st_fmt_done;

  // Slot lookups
  slot_t [NumUplinks-1:0] fmt_st_view_slot;
  slot_view_t [NumUplinks-1:0] st_fmt_view;

  // Uplinks
  logic [NumUplinks-1:0][BeatW-1:0] up_tdata;
  logic [NumUplinks-1:0] up_tvalid;
  logic [NumUplinks-1:0] up_tlast;
  logic [NumUplinks-1:0] up_tready;
  logic [NumUplinks-1:0] up_xoff;

  // Knobs of the current phase
  int records_to_send;
  int source_gap_max;
  bit tready_always;
  bit xoff_enable;
  int bm_ready_percent;
  int read_latency;
  int extra_delay_max;
  int truncate_percent;
  int chain_bad_percent;
  int desc_bad_percent;
  int data_bad_percent;
  int corrected_percent;
  int event_percent;
  int event_slices_max;
  int streaming_view_percent;
  int edge_hit_percent;
  int event_ticks_max;
  int event_window_max;
  int hits_max;
  int hits_min;
  int links_max;
  int uplinks_choice;
  bit measure_throughput;
  bit measure_events;
  bit xoff_directed;
  int early_percent;
  int late_truncate_percent;
  int final_percent;
  int done_percent;
  int noise_percent;
  int first_chain_hits;
  bit tready_hold;

  // Bookkeeping
  int errors;
  int checks;
  int cycle;
  int records_made;
  int records_received;
  int records_done;
  int beats_checked;
  int blocks_checked;
  int truncated_records;
  int poisoned_records;
  int xoff_max_seen;
  int stall_cycles_total;
  int throughput_records;
  int xoff_rise_starts;
  int event_records;
  int event_slices_seen[MaxEventSlices+1];
  int streaming_views;
  int whole_short_slices;
  int edge_start_hits;
  int edge_end_hits;
  int empty_window_chains;
  int fixed_records;
  int event_pages_total;
  int event_cycles_total;
  int event_budget_total;
  int walk_reads_total;
  int event_beats_total;
  int walk_cycles_total;
  int walk_reads[NumUplinks];
  int walk_first_cycle[NumUplinks];
  int walk_last_cycle[NumUplinks];
  bit walk_measured[NumUplinks];
  int slot_wraps;
  int early_records;
  int handover_finals;
  int waiting_finals;
  int late_truncations;
  int split_truncations;
  int noise_events;
  bit stall_counting;
  int stall_reads[NumLinks];
  int stall_records;
  slice_id_t next_slice_id;
  epoch_t current_epoch;
  logic [2:0] current_uplinks;
  int source_gap;

  formatter_record source_record;
  formatter_record early_live[$];
  formatter_record final_record;
  formatter_record lane_record[NumUplinks];
  formatter_record uplink_expected[NumUplinks][$];
  formatter_record uplink_current[NumUplinks];
  formatter_record page_owner[int];
  int page_link[int];
  int page_index[int];
  int page_slice[int];
  int free_pages[$];

  logic [NumUplinks-1:0] lane_busy;
  logic [NumUplinks-1:0] xoff_prev;
  logic [ResetStages-1:0] core_live_q;
  int xoff_beats[NumUplinks];
  int xoff_hold[NumUplinks];
  bit uplink_id_known[NumUplinks];
  slice_id_t uplink_last_id[NumUplinks];
  int uplink_beat_cycle[NumUplinks];

  // Read port model state
  int rsp_due[NumUplinks][$];
  rd_rsp_t rsp_queue[NumUplinks][$];
  int last_due[NumUplinks];

  bw_uplink_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .st_us_rec_valid(st_us_rec_valid),
      .st_us_rec(st_us_rec),
      .us_st_rec_ready(us_st_rec_ready),
      .us_fmt_start_valid(us_fmt_start_valid),
      .us_fmt_rec(us_fmt_rec),
      .fmt_us_idle(fmt_us_idle),
      .fmt_us_tvalid(fmt_us_tvalid),
      .fmt_us_tdata(fmt_us_tdata),
      .fmt_us_tlast(fmt_us_tlast),
      .us_fmt_tready(us_fmt_tready),
      .up_tdata(up_tdata),
      .up_tvalid(up_tvalid),
      .up_tlast(up_tlast),
      .up_tready(up_tready),
      .up_xoff(up_xoff)
  );

  for (genvar lane = 0; lane < NumUplinks; lane++) begin : g_lane
    bw_formatter u_formatter (
        .clk(clk),
        .rst_n(rst_n),
        .us_fmt_start_valid(us_fmt_start_valid[lane]),
        .us_fmt_rec(us_fmt_rec),
        .fmt_us_idle(fmt_us_idle[lane]),
        .fmt_bm_req_valid(fmt_bm_req_valid[lane]),
        .fmt_bm_req(fmt_bm_req[lane]),
        .bm_fmt_req_ready(bm_fmt_req_ready[lane]),
        .bm_fmt_rsp_valid(bm_fmt_rsp_valid[lane]),
        .bm_fmt_rsp(bm_fmt_rsp[lane]),
        .bm_fmt_final_valid(bm_fmt_final_valid),
        .bm_fmt_final(bm_fmt_final),
        .st_fmt_done_valid(st_fmt_done_valid),
        .st_fmt_done(st_fmt_done),
        .fmt_st_view_slot(fmt_st_view_slot[lane]),
        .st_fmt_view(st_fmt_view[lane]),
        .fmt_us_tvalid(fmt_us_tvalid[lane]),
        .fmt_us_tdata(fmt_us_tdata[lane]),
        .fmt_us_tlast(fmt_us_tlast[lane]),
        .us_fmt_tready(us_fmt_tready[lane]),
        .fmt_st_done_valid(fmt_st_done_valid[lane]),
        .fmt_st_done(fmt_st_done[lane]),
        .fmt_mon_trunc_valid(fmt_mon_trunc_valid[lane]),
        .fmt_mon_trunc(fmt_mon_trunc[lane])
    );
  end

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(input string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  function automatic bit percent(input int chance);
    return $urandom_range(99, 0) < chance;
  endfunction

  // Hand a page back to the pool
  function automatic void free_record(input formatter_record record);
    for (int slice = 0; slice < MaxEventSlices; slice++) begin
      for (int link = 0; link < NumLinks; link++) begin
        for (int index = 0; index < record.pages[slice][link].size(); index++) begin
          page_owner.delete(int'(record.pages[slice][link][index]));
          free_pages.push_back(int'(record.pages[slice][link][index]));
        end
      end
    end
  endfunction

  // Store one chain of sorted ticks as pages with random faults
  function automatic void place_chain(input formatter_record record, input int slice,
                                      input int link, input int ticks[$]);
    int page_total;
    page_t page;
    page_data_t data;
    int hit;

    foreach (ticks[index]) begin
      record.hit_words[slice][link].push_back({1'b0, tick_t'(ticks[index]), payload_t'($urandom())
                                              });
    end
    record.chain_bad[slice][link] = percent(chain_bad_percent);
    record.chain_corrected[slice][link] = percent(corrected_percent);
    page_total = (ticks.size() + HitsPerPage - 1) / HitsPerPage;
    for (int index = 0; index < page_total; index++) begin
      page = page_t'(free_pages.pop_front());
      record.pages[slice][link].push_back(page);
      page_owner[int'(page)] = record;
      page_link[int'(page)]  = link;
      page_index[int'(page)] = index;
      page_slice[int'(page)] = slice;
      record.page_desc_bad[slice][link].push_back(percent(desc_bad_percent));
      record.page_data_bad[slice][link].push_back(percent(data_bad_percent
                                                  ) ? 8'(1 << $urandom_range(7, 0)) : 8'h00);
      record.page_corrected[slice][link].push_back(percent(corrected_percent));
      for (int slot = 0; slot < HitsPerPage; slot++) begin
        hit = index * HitsPerPage + slot;
        data[32*slot+:32] = (hit < ticks.size()) ? record.hit_words[slice][link][hit] : $urandom();
      end
      record.page_data[slice][link].push_back(data);
    end
  endfunction

  // Sorted hit ticks inside a slice, with optional ticks placed on given edges
  function automatic void draw_ticks(input int slice_ticks, input int count, input int edges[$],
                                     ref int ticks[$]);
    ticks.delete();
    for (int hit = 0; hit < count; hit++) begin
      ticks.push_back($urandom_range(slice_ticks - 1, 0));
    end
    foreach (edges[index]) begin
      if (edges[index] >= 0 && edges[index] < slice_ticks && percent(edge_hit_percent)) begin
        ticks.push_back(edges[index]);
      end
    end
    ticks.sort();
  endfunction

  // Make an event over consecutive covered slices, with views, chains and faults
  function automatic formatter_record make_event(input formatter_record record);
    int slices;
    int first_offset;
    int length;
    int span;
    int covered_start;
    int ticks[$];
    int edges[$];
    int hits;
    longint low;
    longint high;
    model_view_t view;
    bit any_kept;

    slices = $urandom_range(event_slices_max, 1);
    record.rec.is_event = 1'b1;
    record.rec.slot_count = slot_count_t'(slices);
    record.rec.mode = MODE_TRIGGERED;
    record.rec.trigger_before = trigger_ticks_t'($urandom());

    // Consecutive slices, the inner ones wholly inside the window
    covered_start = 0;
    for (int slice = 0; slice < slices; slice++) begin
      view.start = (slice == 0) ? {$urandom_range(16'hFFFF, 0), $urandom()} :
          record.views[slice-1].start + tick_time_t'(record.views[slice-1].ticks);
      view.ticks = slice_ticks_t'($urandom_range(event_ticks_max, MinSliceTicks));
      if (slice > 0 && slice < slices - 1 && percent(50)) begin
        view.ticks = slice_ticks_t'(MinSliceTicks);
        whole_short_slices++;
      end
      view.mode = (slices > 1 && percent(streaming_view_percent)) ? MODE_STREAMING : MODE_TRIGGERED;
      view.chain_mask = '0;
      record.views.push_back(view);
    end
    if (slices == 1) begin
      first_offset = $urandom_range(int'(record.views[0].ticks) - 1, 0);
      length = int'(record.views[0].ticks) - first_offset;
      if (event_window_max > 0 && length > event_window_max) begin
        length = event_window_max;
      end
      length = $urandom_range(length, 1);
    end else begin
      first_offset = $urandom_range(int'(record.views[0].ticks) - 1, 0);
      span = 0;
      for (int slice = 0; slice < slices - 1; slice++) begin
        span += int'(record.views[slice].ticks);
      end
      length = span - first_offset + $urandom_range(int'(record.views[slices-1].ticks), 1);
    end
    record.rec.start = record.views[0].start + tick_time_t'(first_offset);
    record.rec.ticks = slice_ticks_t'(length);

    // Chains per covered slice; the event's links are those with a chain in a triggered slice
    record.rec.chain_mask = '0;
    for (int slice = 0; slice < slices; slice++) begin
      if (record.views[slice].mode == MODE_STREAMING) begin
        streaming_views++;
      end
      for (int pick = $urandom_range(links_max, 0); pick > 0; pick--) begin
        record.views[slice].chain_mask[$urandom_range(NumLinks-1, 0)] = 1'b1;
      end
      record.views[slice].chain_mask &= record.rec.link_mask;
      if (record.views[slice].mode == MODE_TRIGGERED) begin
        record.rec.chain_mask |= record.views[slice].chain_mask;
      end
    end
    for (int slice = 0; slice < slices; slice++) begin
      low  = longint'(record.rec.start) - longint'(record.views[slice].start);
      high = low + longint'(record.rec.ticks);
      edges.delete();
      edges.push_back(int'(low));
      edges.push_back(int'(high) - 1);
      edges.push_back(int'(high));
      for (int link = 0; link < NumLinks; link++) begin
        if (!record.views[slice].chain_mask[link]) begin
          continue;
        end
        hits = $urandom_range(hits_max, hits_min);
        draw_ticks(int'(record.views[slice].ticks), hits, edges, ticks);
        any_kept = 0;
        foreach (ticks[index]) begin
          edge_start_hits += (ticks[index] == low);
          edge_end_hits += (ticks[index] == high - 1 || ticks[index] == high);
          any_kept |= ticks[index] >= low && ticks[index] < high;
        end
        if (!any_kept && record.walks(slice, link)) begin
          empty_window_chains++;
        end
        place_chain(record, slice, link, ticks);
      end
    end
    if (int'(record.rec.slot) + slices > NumSlots) begin
      slot_wraps++;
    end
    event_slices_seen[slices]++;
    event_records++;
    return record;
  endfunction

  // Turn a slice record into one dispatched before close: some chains are final at dispatch,
  // the rest follow as final events, and the close may add flags, dead links and a truncation
  function automatic void make_early(input formatter_record record);
    record.rec.early = 1'b1;
    record.rec.flags.truncated = percent(2);
    record.rec.flags.closed_by_depth = 1'b0;
    record.rec.flags.run_stop = 1'b0;
    record.rec.chain_mask = '0;
    for (int link = 0; link < NumLinks; link++) begin
      if (record.full_mask[link]) begin
        if (percent(40)) begin
          record.rec.chain_mask[link] = 1'b1;
        end else begin
          record.final_pending.push_back(link);
        end
      end
    end
    record.final_pending.shuffle();
    record.rec.dead_mask = link_mask_t'($urandom()) & record.rec.link_mask;
    record.close_flags = record.rec.flags;
    record.close_flags.closed_by_depth = percent(30);
    record.close_flags.run_stop = percent(5);
    if (percent(late_truncate_percent)) begin
      record.close_flags.truncated = 1'b1;
      late_truncations++;
    end
    record.close_dead = link_mask_t'($urandom()) & record.rec.link_mask;
    early_live.push_back(record);
    early_records++;
  endfunction

  // Make a record with random chains and faults, and place its pages
  function automatic formatter_record make_record();
    formatter_record record;
    int hits;
    int tick;
    int links;
    int ticks[$];
    model_view_t view;

    record = new();
    if (percent(10)) begin
      current_epoch   = current_epoch + 1'b1;
      current_uplinks = (uplinks_choice != 0) ? 3'(uplinks_choice) : (percent(50) ? 3'd2 : 3'd4);
    end
    record.rec.is_event = 1'b0;
    record.rec.slot_count = slot_count_t'(1);
    record.rec.trigger_before = trigger_ticks_t'($urandom());
    record.rec.slot = slot_t'(next_slice_id);
    record.rec.slice_id = next_slice_id;
    next_slice_id = next_slice_id + 1'b1;
    record.rec.epoch = current_epoch;
    record.rec.start = {$urandom_range(16'hFFFF, 0), $urandom()};
    record.rec.ticks = slice_ticks_t'($urandom_range(MaxSliceTicks, MinSliceTicks));
    record.rec.mode = MODE_STREAMING;
    record.rec.uplinks = current_uplinks;
    record.rec.link_mask = link_mask_t'($urandom()) |
        link_mask_t'(1 << $urandom_range(NumLinks - 1, 0));
    record.rec.chain_mask = '0;
    links = $urandom_range(links_max, 0);
    for (int pick = 0; pick < links; pick++) begin
      record.rec.chain_mask[$urandom_range(NumLinks-1, 0)] = 1'b1;
    end
    record.rec.chain_mask &= record.rec.link_mask;
    record.rec.dead_mask = link_mask_t'($urandom()) & record.rec.link_mask;
    record.rec.flags = '0;
    record.rec.flags.truncated = percent(truncate_percent);
    record.rec.flags.closed_by_depth = percent(30);
    record.rec.flags.run_stop = percent(5);
    record.rec.flags.ecc_corrected = percent(5);
    if (record.rec.flags.truncated) begin
      truncated_records++;
    end
    record.rec.early   = 1'b0;
    record.full_mask   = record.rec.chain_mask;
    record.close_flags = record.rec.flags;
    record.close_dead  = record.rec.dead_mask;

    if (percent(event_percent)) begin
      void'(make_event(record));
    end else begin
      view.start = record.rec.start;
      view.ticks = record.rec.ticks;
      view.chain_mask = record.rec.chain_mask;
      view.mode = MODE_STREAMING;
      record.views.push_back(view);

      // Hits in time order, then pages of 16
      for (int link = 0; link < NumLinks; link++) begin
        if (!record.rec.chain_mask[link]) begin
          continue;
        end
        hits = $urandom_range(hits_max, hits_min);
        if (first_chain_hits > 0 && (record.rec.chain_mask & ((link_mask_t'(1) << link) - 1)) == '0)
        begin
          hits = first_chain_hits;
        end
        tick = $urandom_range(int'(record.rec.ticks) / 2, 0);
        ticks.delete();
        for (int hit = 0; hit < hits; hit++) begin
          ticks.push_back(tick);
          if (tick < int'(record.rec.ticks) - 1 && percent(40)) begin
            tick++;
          end
        end
        place_chain(record, 0, link, ticks);
      end
      if (percent(early_percent)) begin
        make_early(record);
      end
    end
    record.final_known = record.rec.chain_mask;
    record.plan_whole();
    record.build();

    // The lane's truncation reports and the uplink decide which chains were dropped
    record.drop_seen = '0;
    if (record.poison_mask != '0) begin
      poisoned_records++;
    end
    if (record.fixed_links != '0) begin
      fixed_records++;
    end
    records_made++;
    return record;
  endfunction

  // Covered slice index of a slot, or -1
  function automatic int covered_index(input formatter_record record, input slot_t slot);
    int index;
    index = int'(slot_t'(slot - record.rec.slot));
    return (index < int'(record.rec.slot_count)) ? index : -1;
  endfunction

  // Answer one read from the chains of the lane's record
  function automatic rd_rsp_t serve_read(input int lane, input rd_req_t request);
    rd_rsp_t response;
    formatter_record record;
    formatter_record owner;
    int link;
    int index;
    int slice;

    response = '0;
    response.kind = request.kind;
    record = lane_record[lane];
    if (record == null || record.done_seen) begin
      fail($sformatf("lane %0d read while it holds no record", lane));
      return response;
    end
    checks++;

    if (request.kind == RD_CHAIN) begin
      link  = int'(request.link);
      slice = covered_index(record, request.slot);
      if (slice < 0) begin
        fail($sformatf(
             "lane %0d chain read of slot %0d, record covers %0d from %0d",
             lane,
             request.slot,
             record.rec.slot_count,
             record.rec.slot
             ));
        return response;
      end
      if ((record.rec.is_event ? !record.rec.chain_mask[link] : !record.final_known[link]) ||
          record.chain_read[slice][link] || (record.rec.is_event && !record.walks(
              slice, link
          ))) begin
        fail($sformatf(
             "lane %0d chain read of slot %0d link %0d not expected", lane, request.slot, link));
        return response;
      end
      record.chain_read[slice][link] = 1;
      response.desc_corrected = record.chain_corrected[slice][link];
      if (record.chain_bad[slice][link]) begin
        response.chain = chain_desc_t'({$urandom(), $urandom()});
        response.desc_uncorrectable = 1'b1;
      end else begin
        response.chain.head  = record.pages[slice][link][0];
        response.chain.tail  = record.pages[slice][link][$];
        response.chain.pages = ChainPagesW'(record.pages[slice][link].size());
        response.chain.hits  = ChainHitsW'(record.hit_words[slice][link].size());
      end
      return response;
    end

    // Page reads
    if (!page_owner.exists(int'(request.page))) begin
      fail($sformatf("lane %0d read page %0d, which holds no chain", lane, request.page));
      return response;
    end
    owner = page_owner[int'(request.page)];
    link  = page_link[int'(request.page)];
    index = page_index[int'(request.page)];
    slice = page_slice[int'(request.page)];
    if (owner != record || (record.rec.flags.truncated && !record.rec.is_event) ||
        record.drop_seen[link]) begin
      fail($sformatf(
           "lane %0d read page %0d of another record or a dropped chain", lane, request.page));
      return response;
    end
    if (!record.rec.is_event) begin
      record.page_read_links[link] = 1'b1;
    end
    if (record.cut_page(slice, link) >= 0 && index > record.cut_page(slice, link)) begin
      fail($sformatf("lane %0d read page %0d past an uncorrectable descriptor", lane, request.page
           ));
    end
    if (record.rec.is_event && index >= record.event_pages_read(slice, link)) begin
      fail($sformatf("lane %0d read page %0d past the window end", lane, request.page));
    end
    response.data = record.page_data[slice][link][index];
    response.data_uncorrectable = record.page_data_bad[slice][link][index];
    response.desc.next_valid = index + 1 < record.pages[slice][link].size();
    response.desc.next_page = response.desc.next_valid ? record.pages[slice][link][index+1] : '0;
    response.desc.hit_count = 5'((index + 1 < record.pages[slice][link].size()) ? HitsPerPage :
        record.hit_words[slice][link].size() - index * HitsPerPage);
    response.desc.first_tick = record.page_data[slice][link][index][30:19];
    if (record.page_corrected[slice][link][index]) begin
      if ($urandom_range(1, 0) == 1) begin
        response.data_corrected = 1'b1;
      end else begin
        response.desc_corrected = 1'b1;
      end
    end
    if (record.page_desc_bad[slice][link][index]) begin
      response.desc = page_desc_t'($urandom());
      response.desc_uncorrectable = 1'b1;
    end
    return response;
  endfunction

  // Slice table views, one cycle after the lookup
  always @(posedge clk) begin
    formatter_record record;
    int slice;
    for (int lane = 0; lane < NumUplinks; lane++) begin
      record = lane_record[lane];
      slice  = (record == null) ? -1 : covered_index(record, fmt_st_view_slot[lane]);
      if (slice >= 0 && slice < record.views.size()) begin
        st_fmt_view[lane].start <= record.views[slice].start;
        st_fmt_view[lane].ticks <= record.views[slice].ticks;
        st_fmt_view[lane].chain_mask <= record.views[slice].chain_mask;
        st_fmt_view[lane].mode <= record.views[slice].mode;
      end else begin
        st_fmt_view[lane] <= slot_view_t'({$urandom(), $urandom(), $urandom()});
      end
    end
  end

  // Cycle-by-cycle models and checks
  always @(posedge clk) begin
    int chosen;
    int expected_lane;
    formatter_record record;

    cycle <= cycle + 1;

    if (rst_n) begin
      // Lane completions
      for (int lane = 0; lane < NumUplinks; lane++) begin
        record = lane_record[lane];
        if (fmt_mon_trunc_valid[lane]) begin
          int link;
          checks++;
          link = int'(fmt_mon_trunc[lane].link);
          if (record == null || record.rec.is_event || !record.close_flags.truncated ||
              link >= NumLinks || !record.full_mask[link] || record.drop_seen[link]) begin
            fail($sformatf("lane %0d truncation report for link %0d not expected", lane, link));
          end else if (record.rec.early && !record.rec.flags.truncated && !record.done_driven) begin
            fail($sformatf("lane %0d dropped link %0d before the done event", lane, link));
          end else begin
            if (int'(fmt_mon_trunc[lane].hits) != record.chain_hits(link)) begin
              fail($sformatf(
                   "lane %0d truncation report link %0d hits %0d, expected %0d",
                   lane,
                   link,
                   fmt_mon_trunc[lane].hits,
                   record.chain_hits(
                       link
                   )
                   ));
            end
            record.drop_seen[link] = 1'b1;
            record.trunc_seen++;
          end
        end
        if (fmt_st_done_valid[lane]) begin
          checks++;
          if (record == null || !record.last_beat_left_lane || record.done_seen) begin
            fail($sformatf("lane %0d done without a finished record", lane));
          end else begin
            // The flags and poisoned links do not depend on the block order
            if (!record.rec.is_event) begin
              record.block_order.delete();
              for (int link = 0; link < NumLinks; link++) begin
                if (record.full_mask[link] && !record.drop_seen[link]) begin
                  record.block_order.push_back(link);
                end
              end
              record.build();
            end
            if (fmt_st_done[lane].is_event != record.rec.is_event ||
                fmt_st_done[lane].slot != record.rec.slot ||
                fmt_st_done[lane].slot_count != record.rec.slot_count ||
                fmt_st_done[lane].poison_mask != record.poison_mask ||
                fmt_st_done[lane].flags != record.final_flags) begin
              fail($sformatf(
                   "record %0d done event %0b slot %0d+%0d poison %h flags %h, expected %0b %0d+%0d %h %h",
                   record.rec.slice_id,
                   fmt_st_done[lane].is_event,
                   fmt_st_done[lane].slot,
                   fmt_st_done[lane].slot_count,
                   fmt_st_done[lane].poison_mask,
                   fmt_st_done[lane].flags,
                   record.rec.is_event,
                   record.rec.slot,
                   record.rec.slot_count,
                   record.poison_mask,
                   record.final_flags
                   ));
            end
            if (!record.rec.is_event && record.rec.flags.truncated &&
                record.drop_seen != record.full_mask) begin
              fail($sformatf(
                   "slice %0d truncated at dispatch dropped links %h of %h",
                   record.rec.slice_id,
                   record.drop_seen,
                   record.full_mask
                   ));
            end
            if (record.rec.early && !record.done_driven) begin
              fail($sformatf("slice %0d finished before its done event", record.rec.slice_id));
            end
            if (record.drop_seen != '0 && record.drop_seen != record.full_mask) begin
              split_truncations++;
            end
            record.done_seen = 1;
            records_done++;
            free_record(record);
          end
        end
        if (fmt_us_tvalid[lane] && us_fmt_tready[lane] && fmt_us_tlast[lane]) begin
          if (record != null) begin
            record.last_beat_left_lane = 1;
          end
          lane_busy[lane] <= 1'b0;
        end
        if (fmt_us_idle[lane] == lane_busy[lane]) begin
          fail($sformatf(
               "lane %0d idle is %0b while it holds %s",
               lane,
               fmt_us_idle[lane],
               lane_busy[lane] ? "a record" : "none"
               ));
        end
      end

      // Record assignment
      chosen = -1;
      expected_lane = -1;
      for (int lane = NumUplinks - 1; lane >= 0; lane--) begin
        if (us_fmt_start_valid[lane]) begin
          if (chosen >= 0) begin
            fail("two lanes started at once");
          end
          chosen = lane;
        end
        if (st_us_rec_valid && lane < int'(st_us_rec.uplinks) && !lane_busy[lane] &&
            !xoff_prev[lane]) begin
          expected_lane = lane;
        end
      end
      if (st_us_rec_valid) begin
        checks++;
        if (chosen != expected_lane) begin
          fail($sformatf(
               "slice %0d went to lane %0d, expected lane %0d",
               st_us_rec.slice_id,
               chosen,
               expected_lane
               ));
        end
        if ((chosen >= 0) != us_st_rec_ready) begin
          fail("record ready does not match the lane start");
        end
      end else if (chosen >= 0) begin
        fail("lane started with no record offered");
      end
      if (chosen >= 0 && st_us_rec_valid) begin
        if (lane_record[chosen] != null && !lane_record[chosen].done_seen) begin
          fail($sformatf("lane %0d started before its last record was done", chosen));
        end
        if (up_xoff[chosen]) begin
          xoff_rise_starts++;
        end
        source_record.lane = chosen;
        source_record.start_cycle = cycle;
        source_record.handover_cycle = cycle;
        flush_walk_rate(chosen);
        walk_measured[chosen] = measure_events && source_record.rec.is_event;
        lane_record[chosen]   = source_record;
        uplink_expected[chosen].push_back(source_record);
        lane_busy[chosen] <= 1'b1;
      end

      // Record source
      if (!st_us_rec_valid || us_st_rec_ready) begin
        st_us_rec_valid <= 1'b0;
        if (source_gap > 0) begin
          source_gap--;
        end else if (records_to_send > 0 && !slot_held(slot_t'(next_slice_id))) begin
          source_record = make_record();
          st_us_rec <= source_record.rec;
          st_us_rec_valid <= 1'b1;
          records_to_send--;
          source_gap = $urandom_range(source_gap_max, 0);
        end
      end

      // A final event of the offered record joins its chain mask from the next cycle, unless the
      // record was handed over in the cycle of the event
      if (bm_fmt_final_valid && final_record != null) begin
        record = final_record;
        record.final_known[bm_fmt_final.link] = 1'b1;
        record.last_final_cycle = cycle;
        if (record.handover_cycle == cycle) begin
          handover_finals++;
        end else if (record.handover_cycle < 0) begin
          record.rec.chain_mask[bm_fmt_final.link] = 1'b1;
          st_us_rec.chain_mask[bm_fmt_final.link] <= 1'b1;
        end else begin
          waiting_finals++;
        end
      end
      drive_early_events();

      // Uplink scoreboard
      for (int uplink = 0; uplink < NumUplinks; uplink++) begin
        if (xoff_prev[uplink]) begin
          if (up_tvalid[uplink] && up_tready[uplink]) begin
            xoff_beats[uplink]++;
          end
        end else begin
          xoff_beats[uplink] = 0;
        end
        if (xoff_beats[uplink] > xoff_max_seen) begin
          xoff_max_seen = xoff_beats[uplink];
        end
        if (xoff_beats[uplink] > MaxXoffBeats) begin
          fail($sformatf("uplink %0d took %0d beats under XOFF", uplink, xoff_beats[uplink]));
        end

        if (!(up_tvalid[uplink] && up_tready[uplink])) begin
          continue;
        end
        if (uplink_current[uplink] == null) begin
          if (uplink_expected[uplink].size() == 0) begin
            fail($sformatf("uplink %0d beat outside any record", uplink));
            continue;
          end
          uplink_current[uplink] = uplink_expected[uplink].pop_front();
          record = uplink_current[uplink];
          checks++;
          if (uplink_id_known[uplink] && $signed(
                  record.rec.slice_id - uplink_last_id[uplink]
              ) <= 0) begin
            fail($sformatf(
                 "uplink %0d slice %0d after %0d",
                 uplink,
                 record.rec.slice_id,
                 uplink_last_id[uplink]
                 ));
          end
          uplink_id_known[uplink] = 1;
          uplink_last_id[uplink]  = record.rec.slice_id;
        end
        record = uplink_current[uplink];
        checks++;
        beats_checked++;

        // A slice record's block order is known only at its end, so its beats are compared then
        record.beats_received.push_back(up_tdata[uplink]);
        if (!record.rec.is_event && (up_tlast[uplink] || record.beats_seen > 40000)) begin
          string problem;
          problem = record.take_order();
          if (problem != "") begin
            fail($sformatf("uplink %0d slice %0d: %s", uplink, record.rec.slice_id, problem));
          end
          record.build();
          if (record.beats_received.size() != record.beats.size()) begin
            fail($sformatf(
                 "uplink %0d slice %0d has %0d beats, expected %0d",
                 uplink,
                 record.rec.slice_id,
                 record.beats_received.size(),
                 record.beats.size()
                 ));
          end
          foreach (record.beats_received[index]) begin
            if (index < record.beats.size() && record.beats_received[index] !== record.beats[index]
                ) begin
              fail($sformatf(
                   "uplink %0d slice %0d beat %0d: %h, expected %h",
                   uplink,
                   record.rec.slice_id,
                   index,
                   record.beats_received[index],
                   record.beats[index]
                   ));
            end
          end
        end
        if (record.rec.is_event && (up_tdata[uplink] !== record.beats[record.beats_seen] ||
            up_tlast[uplink] !== (record.beats_seen == record.beats.size() - 1))) begin
          fail($sformatf(
               "uplink %0d slice %0d beat %0d: %h last %0b, expected %h last %0b",
               uplink,
               record.rec.slice_id,
               record.beats_seen,
               up_tdata[uplink],
               up_tlast[uplink],
               record.beats[record.beats_seen],
               record.beats_seen == record.beats.size() - 1
               ));
        end
        if (record.beats_seen == 4) begin
          record.first_block_cycle = cycle;
        end
        if (measure_throughput && record.beats_seen > 4 &&
            cycle != uplink_beat_cycle[uplink] + 1) begin
          stall_cycles_total += cycle - uplink_beat_cycle[uplink] - 1;
        end
        uplink_beat_cycle[uplink] = cycle;
        record.beats_seen++;
        if (up_tlast[uplink] || (record.rec.is_event && record.beats_seen == record.beats.size()) ||
            record.beats_seen > 40000) begin
          if (record.rec.is_event && record.beats_seen != record.beats.size()) begin
            fail($sformatf(
                 "slice %0d ended after %0d of %0d beats",
                 record.rec.slice_id,
                 record.beats_seen,
                 record.beats.size()
                 ));
          end
          record.last_beat_cycle = cycle;
          blocks_checked += record.rec.is_event ? $countones(
              record.rec.chain_mask
          ) : record.block_order.size();
          records_received++;
          uplink_current[uplink] = null;
          if (measure_throughput) begin
            throughput_records++;
          end
          if (measure_events && record.rec.is_event) begin
            event_cycles_total += cycle - record.start_cycle;
            event_pages_total += record.pages_expected;
            event_beats_total += record.beats.size();
            event_budget_total += record.beats.size() +
                record.pages_expected * (read_latency + extra_delay_max + 1) +
                record.chains_expected * 4 + 40;
          end
        end
      end
    end

    xoff_prev <= core_live_q[ResetStages-1] ? up_xoff : '0;
  end

  // A slot is held from its offer until its lane is done, as the slice table holds it. The
  // record made in this cycle counts as offered.
  function automatic bit slot_held(input slot_t slot);
    for (int lane = 0; lane < NumUplinks; lane++) begin
      if (lane_record[lane] != null && !lane_record[lane].done_seen && covered_index(
              lane_record[lane], slot
          ) >= 0) begin
        return 1;
      end
    end
    return source_record != null && source_record.handover_cycle < 0 && covered_index(
        source_record, slot
    ) >= 0;
  endfunction

  // Drive the next final event and done event. Final events of records already sent or not yet
  // made go to slots far from any record in flight.
  function automatic void drive_early_events();
    formatter_record candidates[$];
    formatter_record record;
    int link;
    slot_t slot;

    bm_fmt_final_valid <= 1'b0;
    bm_fmt_final <= chain_final_t'($urandom());
    final_record = null;
    foreach (early_live[index]) begin
      if (early_live[index].final_pending.size() != 0) begin
        candidates.push_back(early_live[index]);
      end
    end
    if (candidates.size() != 0 && percent(final_percent)) begin
      record = candidates[$urandom_range(candidates.size()-1, 0)];
      link   = record.final_pending.pop_front();
      bm_fmt_final_valid <= 1'b1;
      bm_fmt_final <= '{slot: record.rec.slot, link: link_t'(link)};
      final_record = record;
    end else if (percent(noise_percent)) begin
      slot = slot_t'($urandom());
      if (!slot_held(slot)) begin
        bm_fmt_final_valid <= 1'b1;
        bm_fmt_final <= '{slot: slot, link: link_t'($urandom_range(NumLinks - 1, 0))};
        noise_events++;
      end
    end

    // A done event only after the handover and after the slice's last final event
    st_fmt_done_valid <= 1'b0;
    st_fmt_done <= slice_done_t'({$urandom(), $urandom(), $urandom()});
    candidates.delete();
    foreach (early_live[index]) begin
      if (early_live[index].handover_cycle >= 0 && early_live[index].final_pending.size() == 0 &&
          early_live[index] != final_record) begin
        candidates.push_back(early_live[index]);
      end
    end
    if (candidates.size() != 0 && percent(done_percent)) begin
      record = candidates[$urandom_range(candidates.size()-1, 0)];
      st_fmt_done_valid <= 1'b1;
      st_fmt_done <= '{
          slot: record.rec.slot,
          chain_mask: record.full_mask,
          dead_mask: record.close_dead,
          flags: record.close_flags
      };
      record.done_driven = 1;
      foreach (early_live[index]) begin
        if (early_live[index] == record) begin
          early_live.delete(index);
          break;
        end
      end
    end else if (percent(noise_percent)) begin
      slot = slot_t'($urandom());
      if (!slot_held(slot)) begin
        st_fmt_done_valid <= 1'b1;
        st_fmt_done.slot  <= slot;
        noise_events++;
      end
    end
  endfunction

  // Add up the page reads of the last event record on a lane
  function automatic void flush_walk_rate(input int lane);
    if (walk_measured[lane] && walk_reads[lane] > 0) begin
      walk_reads_total += walk_reads[lane];
      walk_cycles_total += walk_last_cycle[lane] - walk_first_cycle[lane] + 1;
    end
    walk_measured[lane] = 0;
    walk_reads[lane] = 0;
  endfunction

  // Follow the units' own reset stages, which keep the scheduler's XOFF flops clear until the
  // core leaves reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_live_q <= '0;
    end else begin
      core_live_q <= {core_live_q, 1'b1};
    end
  end

  // Buffer read ports. Ready comes from a flop and drops at random, and each response comes in
  // order, no sooner than the read latency after its transfer edge and later by a random delay.
  always @(posedge clk) begin
    rd_rsp_t response;
    int due;

    for (int lane = 0; lane < NumUplinks; lane++) begin
      if (!rst_n) begin
        rsp_due[lane].delete();
        rsp_queue[lane].delete();
        bm_fmt_rsp_valid[lane] <= 1'b0;
        bm_fmt_req_ready[lane] <= 1'b0;
        last_due[lane] = 0;
        continue;
      end
      if (fmt_bm_req_valid[lane] && bm_fmt_req_ready[lane]) begin
        // Count page reads from the first to the last of an event record
        if (fmt_bm_req[lane].kind == RD_PAGE && lane_record[lane] != null &&
            lane_record[lane].rec.is_event) begin
          if (walk_reads[lane] == 0) begin
            walk_first_cycle[lane] = cycle;
          end
          walk_last_cycle[lane] = cycle;
          walk_reads[lane]++;
        end
        if (stall_counting && fmt_bm_req[lane].kind == RD_PAGE && page_link.exists(
                int'(fmt_bm_req[lane].page)
            )) begin
          stall_reads[page_link[int'(fmt_bm_req[lane].page)]]++;
        end
        response = serve_read(lane, fmt_bm_req[lane]);
        due = cycle + read_latency - 1 + $urandom_range(extra_delay_max, 0);
        if (due <= last_due[lane]) begin
          due = last_due[lane] + 1;
        end
        last_due[lane] = due;
        rsp_due[lane].push_back(due);
        rsp_queue[lane].push_back(response);
      end
      if (rsp_due[lane].size() != 0 && rsp_due[lane][0] <= cycle) begin
        bm_fmt_rsp_valid[lane] <= 1'b1;
        bm_fmt_rsp[lane] <= rsp_queue[lane].pop_front();
        void'(rsp_due[lane].pop_front());
      end else begin
        bm_fmt_rsp_valid[lane] <= 1'b0;
        bm_fmt_rsp[lane] <= rd_rsp_t'({$urandom(), $urandom()});
      end
      bm_fmt_req_ready[lane] <= percent(bm_ready_percent);
    end
  end

  // Serializers: throttled ready and random XOFF bursts
  always @(posedge clk) begin
    for (int uplink = 0; uplink < NumUplinks; uplink++) begin
      up_tready[uplink] <= !tready_hold && (tready_always || ($urandom_range(14, 0) < 4));
      if (xoff_directed) begin
        xoff_hold[uplink] = 0;
      end else if (!xoff_enable) begin
        up_xoff[uplink] <= 1'b0;
        xoff_hold[uplink] = 0;
      end else if (xoff_hold[uplink] > 0) begin
        xoff_hold[uplink]--;
      end else if (up_xoff[uplink]) begin
        up_xoff[uplink] <= 1'b0;
        xoff_hold[uplink] = $urandom_range(400, 20);
      end else begin
        up_xoff[uplink] <= 1'b1;
        xoff_hold[uplink] = $urandom_range(120, 1);
      end
    end
  end

  // Drop everything in flight, as a core reset does
  function automatic void forget_records();
    for (int lane = 0; lane < NumUplinks; lane++) begin
      if (lane_record[lane] != null && !lane_record[lane].done_seen) begin
        free_record(lane_record[lane]);
        lane_record[lane].done_seen = 1;
      end
      lane_record[lane] = null;
      uplink_expected[lane].delete();
      uplink_current[lane] = null;
      uplink_id_known[lane] = 0;
      xoff_beats[lane] = 0;
    end
    if (st_us_rec_valid && source_record != null && source_record.lane < 0) begin
      free_record(source_record);
    end
    source_record = null;
    early_live.delete();
    final_record = null;
    bm_fmt_final_valid = 1'b0;
    st_fmt_done_valid = 1'b0;
    lane_busy = '0;
  endfunction

  task automatic wait_drained(input string phase);
    int waited;
    waited = 0;
    while ((records_to_send > 0 || st_us_rec_valid || records_done < records_made ||
            records_received < records_made) && waited < DrainTimeout) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= DrainTimeout) begin
      fail($sformatf(
           "%s: %0d of %0d records received, %0d done, after %0d cycles",
           phase,
           records_received,
           records_made,
           records_done,
           waited
           ));

      // Stop at once, because a lane that never drains leaves every later phase to time out
      $fatal(1, "TEST FAILED: phase %s did not drain", phase);
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic set_defaults();
    source_gap_max = 30;
    tready_always = 0;
    xoff_enable = 1;
    bm_ready_percent = 70;
    extra_delay_max = 6;
    truncate_percent = 10;
    chain_bad_percent = 1;
    desc_bad_percent = 1;
    data_bad_percent = 2;
    corrected_percent = 3;
    event_percent = 30;
    event_slices_max = 3;
    streaming_view_percent = 20;
    edge_hit_percent = 30;
    event_ticks_max = 300;
    event_window_max = 0;
    hits_min = 1;
    hits_max = 70;
    links_max = 14;
    uplinks_choice = 0;
    measure_throughput = 0;
    measure_events = 0;
    xoff_directed = 0;
    early_percent = 30;
    late_truncate_percent = 20;
    final_percent = 30;
    done_percent = 20;
    noise_percent = 10;
    first_chain_hits = 0;
    tready_hold = 0;
  endtask

  task automatic run_phase(input string name, input int count);
    int before_records;
    int before_beats;
    before_records = records_received;
    before_beats   = beats_checked;
    $display("[%0d] phase %s: %0d records", cycle, name, count);
    records_to_send = count;
    wait_drained(name);
    $display("[%0d] phase %s: %0d records and %0d beats checked, %0d errors so far", cycle, name,
             records_received - before_records, beats_checked - before_beats, errors);
  endtask

  // A chain is walked one page at a time, and its next read leaves a cycle after the response.
  // A block sends without a gap only while that round trip fits in the beats of a full page.
  function automatic bit serial_walk_keeps_pace();
    return read_latency + extra_delay_max + 1 <= HitsPerPage / 2;
  endfunction

  `include "bw_tb_reset.svh"

  // Release the reset and wait out the units' own reset stages before any traffic
  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
    repeat (ResetStages) @(posedge clk);
    $display("[%0d] core out of reset", cycle);
  endtask

  initial begin
    logic [31:0] vector[$];
    int waited;
    string test_name;

    if (!$value$plusargs("TEST_NAME=%s", test_name)) begin
      test_name = "tb_formatter";
    end

    // Take the buffer's read latency from the package unless the run names another
    if (!$value$plusargs("READ_LATENCY=%d", read_latency)) begin
      read_latency = BmReadLatency;
    end
    $display("buffer read latency %0d cycles plus a random delay", read_latency);

    errors = 0;
    checks = 0;
    cycle = 0;
    records_made = 0;
    records_received = 0;
    records_done = 0;
    beats_checked = 0;
    blocks_checked = 0;
    truncated_records = 0;
    poisoned_records = 0;
    xoff_max_seen = 0;
    stall_cycles_total = 0;
    throughput_records = 0;
    xoff_rise_starts = 0;
    event_records = 0;
    streaming_views = 0;
    whole_short_slices = 0;
    edge_start_hits = 0;
    edge_end_hits = 0;
    empty_window_chains = 0;
    fixed_records = 0;
    event_pages_total = 0;
    event_cycles_total = 0;
    event_budget_total = 0;
    walk_reads_total = 0;
    walk_cycles_total = 0;
    slot_wraps = 0;
    early_records = 0;
    handover_finals = 0;
    waiting_finals = 0;
    late_truncations = 0;
    split_truncations = 0;
    noise_events = 0;
    stall_counting = 0;
    stall_records = 0;
    final_record = null;
    bm_fmt_final_valid = 1'b0;
    bm_fmt_final = '0;
    st_fmt_done_valid = 1'b0;
    st_fmt_done = '0;
    foreach (event_slices_seen[index]) begin
      event_slices_seen[index] = 0;
    end
    records_to_send = 0;
    source_gap = 0;
    next_slice_id = 32'hFFFF_FFE0;
    current_epoch = 16'h0100;
    current_uplinks = 3'd4;
    lane_busy = '0;
    xoff_prev = '0;
    st_us_rec_valid = 1'b0;
    st_us_rec = '0;
    up_xoff = '0;
    up_tready = '0;
    for (int lane = 0; lane < NumUplinks; lane++) begin
      lane_record[lane] = null;
      uplink_current[lane] = null;
      uplink_id_known[lane] = 0;
      xoff_beats[lane] = 0;
      xoff_hold[lane] = 0;
      last_due[lane] = 0;
    end
    for (int page = 0; page < NumPages; page++) begin
      free_pages.push_back(page);
    end
    free_pages.shuffle();
    set_defaults();

    // Check the model CRC against the standard check value
    for (int index = 0; index < 2; index++) begin
      vector.push_back(
          {
          8'h34 + 8'(4 * index), 8'h33 + 8'(4 * index), 8'h32 + 8'(4 * index), 8'h31 + 8'(4 * index)
          });
    end
    $display("model CRC-32 of \"12345678\": %h", model_crc32(vector));
    checks++;
    if (model_crc32(vector) != 32'h9AE0_DAAF) begin
      fail("model CRC-32 is wrong");
    end

    // Reset
    start_reset();
    repeat (5) @(posedge clk);
    release_reset();

    run_phase("random traffic", 400);

    chain_bad_percent = 12;
    desc_bad_percent  = 8;
    data_bad_percent  = 10;
    truncate_percent  = 30;
    run_phase("uncorrectable errors and truncation", 200);

    hits_min  = 100;
    hits_max  = 400;
    links_max = 6;
    run_phase("long chains", 40);

    set_defaults();
    hits_min  = 1;
    hits_max  = 4;
    links_max = 24;
    run_phase("short blocks", 150);

    set_defaults();
    tready_always = 1;
    xoff_enable = 0;
    bm_ready_percent = 100;
    extra_delay_max = 1;
    hits_min = 20;
    hits_max = 80;
    links_max = 24;
    truncate_percent = 0;
    chain_bad_percent = 0;
    desc_bad_percent = 0;
    data_bad_percent = 0;
    corrected_percent = 0;
    event_percent = 0;
    uplinks_choice = 2;
    source_gap_max = 0;
    early_percent = 0;
    measure_throughput = 1;
    run_phase("throughput", 24);
    checks++;
    $display("[%0d] throughput: %0d records, %0d stall cycles after the first block beat", cycle,
             throughput_records, stall_cycles_total);
    if (throughput_records == 0) begin
      fail("no record measured for throughput");
    end else if (!serial_walk_keeps_pace()) begin
      $display("[%0d] throughput: stalls not checked, a page read takes longer than a page's beats",
               cycle);
    end else if (stall_cycles_total != 0) begin
      fail($sformatf("lane stalled %0d cycles with tready high", stall_cycles_total));
    end

    // Two-page blocks behind many chains with no extra read delay. The next chain must have its
    // second page ready when its block starts, while later chains each hold a first page.
    extra_delay_max = 0;
    hits_min = 17;
    hits_max = 32;
    throughput_records = 0;
    stall_cycles_total = 0;
    run_phase("throughput, two-page blocks", 24);
    checks++;
    $display("[%0d] two-page blocks: %0d records, %0d stall cycles after the first block beat",
             cycle, throughput_records, stall_cycles_total);
    if (throughput_records == 0) begin
      fail("no record measured for throughput on two-page blocks");
    end else if (!serial_walk_keeps_pace()) begin
      $display(
          "[%0d] two-page blocks: stalls not checked, a page read takes longer than a page's beats",
          cycle);
    end else if (stall_cycles_total != 0) begin
      fail($sformatf(
           "lane stalled %0d cycles with tready high on two-page blocks", stall_cycles_total));
    end

    // Records dispatched before close, with final events before, at and after the handover
    set_defaults();
    event_percent = 0;
    early_percent = 100;
    run_phase("early records", 200);

    final_percent = 3;
    done_percent = 5;
    links_max = 24;
    hits_max = 20;
    run_phase("early records, slow final events", 60);

    set_defaults();
    event_percent = 0;
    early_percent = 100;
    late_truncate_percent = 70;
    final_percent = 60;
    done_percent = 90;
    hits_min = 30;
    hits_max = 120;
    links_max = 20;
    chain_bad_percent = 5;
    desc_bad_percent = 3;
    run_phase("early records truncated after the start", 120);

    // Event records of every shape
    set_defaults();
    event_percent = 100;
    corrected_percent = 5;
    run_phase("events", 150);

    event_slices_max = 3;
    edge_hit_percent = 100;
    streaming_view_percent = 40;
    hits_min = 20;
    hits_max = 120;
    links_max = 8;
    run_phase("event window edges", 120);

    set_defaults();
    event_percent = 60;
    chain_bad_percent = 10;
    desc_bad_percent = 8;
    data_bad_percent = 10;
    corrected_percent = 12;
    run_phase("event and slice errors", 150);

    // Event walk rate against the serial chase of each chain
    set_defaults();
    tready_always = 1;
    xoff_enable = 0;
    bm_ready_percent = 100;
    extra_delay_max = 0;
    chain_bad_percent = 0;
    desc_bad_percent = 0;
    data_bad_percent = 0;
    corrected_percent = 0;
    event_percent = 100;
    event_ticks_max = 2000;
    event_slices_max = 1;
    hits_min = 100;
    hits_max = 300;
    links_max = 6;
    source_gap_max = 0;
    uplinks_choice = 2;
    measure_events = 1;
    run_phase("event walk rate", 16);
    checks++;
    $display("[%0d] event walk rate: %0d pages in %0d cycles, budget %0d cycles", cycle,
             event_pages_total, event_cycles_total, event_budget_total);
    for (int lane = 0; lane < NumUplinks; lane++) begin
      flush_walk_rate(lane);
    end
    $display("[%0d] event walk rate: %0d page reads in %0d walking cycles, %0.3f pages per cycle",
             cycle, walk_reads_total, walk_cycles_total,
             real'(walk_reads_total) / real'(walk_cycles_total > 0 ? walk_cycles_total : 1));
    if (event_pages_total == 0 || event_cycles_total > event_budget_total) begin
      fail("event walk slower than one page per chase");
    end
    measure_events = 0;

    // Page reads per cycle with many long chains and short windows, where most pages lie
    // before the window
    set_defaults();
    tready_always = 1;
    xoff_enable = 0;
    bm_ready_percent = 100;
    extra_delay_max = 0;
    chain_bad_percent = 0;
    desc_bad_percent = 0;
    data_bad_percent = 0;
    corrected_percent = 0;
    event_percent = 100;
    event_ticks_max = 512;
    event_window_max = 65;
    event_slices_max = 1;
    hits_min = 400;
    hits_max = 512;
    links_max = 24;
    source_gap_max = 0;
    uplinks_choice = 2;
    measure_events = 1;
    walk_reads_total = 0;
    walk_cycles_total = 0;
    event_beats_total = 0;
    event_cycles_total = 0;
    run_phase("event walk rate, short windows", 12);
    for (int lane = 0; lane < NumUplinks; lane++) begin
      flush_walk_rate(lane);
    end
    $display("[%0d] short windows: %0d page reads in %0d walking cycles, %0.3f pages per cycle",
             cycle, walk_reads_total, walk_cycles_total,
             real'(walk_reads_total) / real'(walk_cycles_total > 0 ? walk_cycles_total : 1));
    $display("[%0d] short windows: %0d beats in %0d cycles from record start to last beat", cycle,
             event_beats_total, event_cycles_total);
    measure_events = 0;

    // Raise XOFF in the cycle a record is assigned to the uplink
    set_defaults();
    xoff_enable = 0;
    source_gap_max = 0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    xoff_directed = 1;
    $display("[%0d] phase XOFF at assignment: 8 records", cycle);
    for (int round = 0; round < 8; round++) begin
      @(negedge clk);
      records_to_send = 1;
      @(negedge clk);
      up_xoff[0] = 1'b1;
      repeat ($urandom_range(80, 10)) @(negedge clk);
      up_xoff[0] = 1'b0;
      wait_drained("XOFF at assignment");
      @(negedge clk);
    end
    xoff_directed = 0;
    $display("[%0d] phase XOFF at assignment: %0d records started as XOFF rose", cycle,
             xoff_rise_starts);

    // Hold the uplinks while a slice record with a long first chain is walked. No page can
    // leave, so the first chain stays the oldest and the second the next, and every later chain
    // must stop once it holds a page. One read is in flight per chain, so each reads one page.
    set_defaults();
    xoff_enable = 0;
    source_gap_max = 0;
    bm_ready_percent = 100;
    truncate_percent = 0;
    chain_bad_percent = 0;
    desc_bad_percent = 0;
    data_bad_percent = 0;
    corrected_percent = 0;
    event_percent = 0;
    early_percent = 0;
    hits_min = 17;
    hits_max = 64;
    links_max = 8;
    first_chain_hits = 320;
    $display("[%0d] phase held uplinks: later chains stop at their first page", cycle);
    for (int round = 0; round < 80 && stall_records < 8; round++) begin
      int position;
      int first_pages;
      formatter_record record;
      extra_delay_max = round % 6;
      @(negedge clk);
      tready_hold = 1;
      foreach (stall_reads[link]) begin
        stall_reads[link] = 0;
      end
      stall_counting  = 1;
      records_to_send = 1;
      while (records_to_send > 0 || source_record == null || source_record.lane < 0) begin
        @(negedge clk);
      end
      record = source_record;
      repeat (400) @(negedge clk);
      stall_counting = 0;

      // Check each chain's reads by its place in the walk
      position = 0;
      first_pages = 0;
      for (int link = 0; link < NumLinks; link++) begin
        if (!record.rec.chain_mask[link]) begin
          continue;
        end
        if (position == 0) begin
          first_pages = record.pages[0][link].size();
          checks++;
          if (stall_reads[link] >= first_pages) begin
            fail($sformatf(
                 "oldest chain of link %0d read whole (%0d pages) with the uplinks held",
                 link,
                 first_pages
                 ));
          end
        end else if (position >= 2) begin
          checks++;
          if (stall_reads[link] > 1) begin
            fail($sformatf(
                 "later chain of link %0d read %0d pages with the uplinks held",
                 link,
                 stall_reads[link]
                 ));
          end
        end
        position++;
      end
      if (position >= 3) begin
        stall_records++;
      end
      tready_hold = 0;
      wait_drained("held uplinks");
    end
    checks++;
    $display("[%0d] phase held uplinks: %0d records with three chains or more", cycle,
             stall_records);
    if (stall_records < 8) begin
      fail("too few records with later chains under held uplinks");
    end

    // Core reset in the middle of records
    set_defaults();
    $display("[%0d] phase core reset: reset during a record", cycle);
    records_to_send = 30;
    waited = 0;
    while (waited < DrainTimeout &&
           !(uplink_current[0] != null && uplink_current[0].beats_seen > 6)) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (waited >= DrainTimeout) begin
      fail("no record reached the middle of a beat stream");
      $fatal(1, "TEST FAILED: %s, no record reached the middle of a beat stream", test_name);
    end
    #2 rst_n = 1'b0;
    #1;
    checks++;
    if (up_tvalid != '0 || fmt_us_tvalid != '0) begin
      fail($sformatf("tvalid %b stayed up in reset", up_tvalid));
    end
    st_us_rec_valid = 1'b0;
    forget_records();
    records_made = records_received;
    records_done = records_received;
    records_to_send = 0;
    repeat (3) begin
      @(posedge clk);
      #1;
      checks++;
      if (up_tvalid != '0) begin
        fail("tvalid rose in reset");
      end
    end
    release_reset();
    run_phase("after core reset", 60);

    $display("records %0d, beats %0d, blocks %0d, truncated %0d, poisoned %0d", records_received,
             beats_checked, blocks_checked, truncated_records, poisoned_records);
    $display("most beats taken under XOFF %0d, records started as XOFF rose %0d", xoff_max_seen,
             xoff_rise_starts);
    $display(
        "events %0d over 1/2/3 slices %0d/%0d/%0d, streaming views %0d, whole short slices %0d",
        event_records, event_slices_seen[1], event_slices_seen[2], event_slices_seen[3],
        streaming_views, whole_short_slices);
    $display("hits on the window start %0d and end %0d, chains with no hit in the window %0d",
             edge_start_hits, edge_end_hits, empty_window_chains);
    $display("records with corrected errors %0d, events whose slots wrap %0d", fixed_records,
             slot_wraps);
    $display("early records %0d, final events at the handover %0d and after it %0d", early_records,
             handover_finals, waiting_finals);
    $display(
        "truncated after the start %0d, with blocks both sent and dropped %0d, stray events %0d",
        late_truncations, split_truncations, noise_events);
    checks++;
    if (early_records == 0 || handover_finals == 0 || waiting_finals == 0 ||
        split_truncations == 0 || noise_events == 0) begin
      fail("an early record case was never made");
    end
    checks++;
    if (xoff_rise_starts == 0) begin
      fail("no record was started in the cycle XOFF rose on its uplink");
    end
    checks++;
    if (event_slices_seen[2] == 0 || event_slices_seen[3] == 0 || streaming_views == 0 ||
        whole_short_slices == 0 || edge_start_hits == 0 || edge_end_hits == 0 ||
        empty_window_chains == 0 || fixed_records == 0 || slot_wraps == 0) begin
      fail("an event case was never made");
    end
    if (errors == 0 && checks > 0 && records_received > 0 && bw_sva_pkg::failures == 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $fatal(1, "TEST FAILED: %s, %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
