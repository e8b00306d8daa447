// Serializer models, record parser and scoreboard

// One record as collected from an uplink
class bw_record;
  int unsigned uplink;
  bit [31:0] items[$];
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  tb_time_t last_tick;
endclass

// Serializer of one uplink: throttled tready and random XOFF
class bw_serializer;
  int unsigned uplink;
  int unsigned beats_per_15 = 4;
  int unsigned credit_limit = 60;
  real stall_chance = 0.0;
  real xoff_chance = 0.0;
  int unsigned xoff_min = 20;
  int unsigned xoff_max = 400;

  protected int unsigned credit;
  protected int unsigned xoff_left;
  bit force_xoff;
  protected int unsigned beats_in_xoff;
  protected bit xoff_seen;

  // Presented beat, for the AXI4-Stream hold rule
  protected bit was_waiting;
  protected bit [63:0] held_data;
  protected bit held_last;

  // Record being collected
  bw_record current;
  int unsigned xoff_cycles;

  function new(int unsigned uplink);
    this.uplink = uplink;
    credit = 15;
  endfunction

  // Drop a record cut by a core reset
  function void core_reset();
    current = null;
    was_waiting = 0;
    xoff_seen = 0;
  endfunction

  // Sample this cycle's beat and choose the next cycle's tready and XOFF
  function bw_record step(longint unsigned cycle, tb_time_t now, bit valid, bit ready, bit last,
                          bit [63:0] data, bit xoff, output bit next_ready, output bit next_xoff);
    bw_record done;
    done = null;

    // Check that a waiting beat stays presented
    if (was_waiting) begin
      bw_report::check(valid, $sformatf("uplink %0d: tvalid fell before the beat was taken", uplink
                       ));
      if (valid)
        bw_report::check(data == held_data && last == held_last, $sformatf(
                         "uplink %0d: tdata or tlast changed while waiting", uplink));
    end
    was_waiting = valid && !ready;
    held_data   = data;
    held_last   = last;

    // Check the XOFF stop distance
    if (xoff && !xoff_seen) beats_in_xoff = 0;
    else if (xoff && valid && ready) begin
      beats_in_xoff++;
      if (beats_in_xoff == 4)
        bw_report::error($sformatf("uplink %0d: more than three beats after XOFF", uplink));
    end
    xoff_seen = xoff;

    // Collect the beat
    if (valid && ready) begin
      if (current == null) begin
        current = new();
        current.uplink = uplink;
        current.first_cycle = cycle;
      end
      current.items.push_back(data[31:0]);
      current.items.push_back(data[63:32]);
      if (last) begin
        current.last_cycle = cycle;
        current.last_tick = now;
        done = current;
        current = null;
      end
      if (credit >= 15) credit -= 15;
    end

    // Throttle to one beat per 3.75 cycles on average
    if (credit < credit_limit) credit += beats_per_15;
    next_ready = credit >= 15 && !tb_chance(stall_chance);

    // Raise XOFF now and then
    if (xoff_left != 0) xoff_left--;
    else if (tb_chance(xoff_chance)) xoff_left = tb_range(xoff_min, xoff_max);
    next_xoff = xoff_left != 0 || force_xoff;
    if (next_xoff) xoff_cycles++;
    return done;
  endfunction
endclass

// Parses records and checks them against the reference model
class bw_scoreboard;
  localparam int unsigned BlockLinesPrinted = 8;

  bw_ref_model model;
  bit allow_truncation;
  bit allow_forced_close;
  bit allow_overflow_loss;
  bit allow_ecc_errors;
  bit [23:0] injected_corrected[int];
  bit [23:0] injected_uncorrectable[int];
  bit check_latency;
  bit check_close_delay;
  int unsigned record_start_allowance_cycles = 500;
  bit [7:0] unchecked_flags;
  bit exempt[int];
  int unsigned records;
  int unsigned hit_items;
  int unsigned closes[bw_close_e];
  int unsigned early_records;
  int unsigned early_closes[bw_close_e];
  int unsigned truncated_late_records;
  bit [31:0] last_id[4];
  bit have_last_id[4];
  bw_run_info order_run;
  longint worst_latency;
  int worst_latency_slice;
  longint latencies[$];
  longint worst_close_delay;
  int worst_close_delay_slice;
  int unsigned debug_records;

  function new(bw_ref_model model);
    this.model = model;
    worst_latency = -1;

    // Start below any delay, because an early record starts before its slice can close
    worst_close_delay = -(longint'(1) << 62);
  endfunction

  function void core_reset();
    foreach (have_last_id[u]) have_last_id[u] = 0;
  endfunction

  protected function void fail(bw_record record, string message);
    bw_report::error(
        $sformatf(
        "uplink %0d record ending at cycle %0d: %s", record.uplink, record.last_cycle, message));
  endfunction

  // Decode the close reason from flags 1 to 3
  static function bw_close_e reason_of(bit [7:0] flags);
    if (flags[3]) return CLOSE_STOP;
    if (flags[2]) return CLOSE_FORCED;
    if (flags[1]) return CLOSE_DEPTH;
    return CLOSE_WATERMARK;
  endfunction

  // Check the reported close reason against the model's
  // Record flag of a close reason, none for the watermark
  protected function bit [7:0] reason_flag(bw_close_e reason);
    case (reason)
      CLOSE_DEPTH: return 8'h02;
      CLOSE_FORCED: return 8'h04;
      CLOSE_STOP: return 8'h08;
      default: return 8'h00;
    endcase
  endfunction

  protected function void check_reason(bw_record record, bw_run_info run, int k, bit [7:0] flags);
    bw_close_e seen;
    bw_close_e expected;
    bit [31:0] id;
    id = run.first_id + k;
    seen = reason_of(flags);
    expected = run.close_reason[k];
    bw_report::check($countones(flags[3:1]) <= 1, $sformatf(
                     "slice %0d: flags %02h give more than one close reason", id, flags));
    if (seen == expected) return;
    if (seen == CLOSE_FORCED && allow_forced_close) return;

    // A test may leave the depth, forced or stop flag unchecked
    if ((|(reason_flag(seen) & unchecked_flags)) || (|(reason_flag(expected) & unchecked_flags)))
      return;
    if (run.reason_either.exists(k) && run.reason_either[k] &&
        seen inside {CLOSE_WATERMARK, CLOSE_DEPTH} && expected inside {CLOSE_WATERMARK, CLOSE_DEPTH})
      return;

    // Items that waited in the receivers under overload leave them in an order the block sets
    if (run.admission_either.exists(k) && seen inside {CLOSE_WATERMARK, CLOSE_DEPTH} &&
        expected inside {CLOSE_WATERMARK, CLOSE_DEPTH})
      return;

    // The block sets the order of a close and a STOP that meet
    if ((seen == CLOSE_STOP || expected == CLOSE_STOP) && run.stopped &&
        run.close_cycle[k] + model.depth_close_allowance_cycles > run.stop_cycle)
      return;
    fail(record, $sformatf("slice %0d: closed by %s, expected %s", id, seen.name(), expected.name()
         ));
  endfunction

  // A slice that a commit moved to a new grid and the model closed again may
  // close in the block for either reason, but only as the links' times allow.
  // The model takes each item before the block does, so its times at the
  // record bound the block's times at the close.
  protected function void check_reclosed(bw_record record, bw_run_info run, int k,
                                         bit [7:0] flags, bit [23:0] dead_mask);
    bw_close_e seen;
    string fault;
    seen = reason_of(flags);
    if (!(seen inside {CLOSE_WATERMARK, CLOSE_DEPTH})) return;
    fault = model.close_fault(k, seen, dead_mask);
    bw_report::check(fault == "", $sformatf(
                     "slice %0d, closed again by the model, closed by %s, but %s",
                     run.first_id + k,
                     seen.name(),
                     fault
                     ));
  endfunction

  // Check one whole record
  function void add(bw_record record);
    bw_run_info run;
    tb_param_set_t set;
    int count;
    int trailer;
    int k;
    int position;
    bit [31:0] id;
    bit [15:0] epoch;
    bit [7:0] header_flags;
    bit [7:0] flags;
    bit [23:0] block_mask;
    bit [23:0] dead_mask;
    bit [23:0] uncorrectable;
    bit [23:0] corrected;
    bit [23:0] expected_uncorrectable;
    bit [23:0] expected_corrected;
    int blocks;
    int total_hits;
    int largest_block;
    int unsent_hits;
    bit truncated_late;
    bit early;
    tb_time_t start;

    records++;
    run = model.run;
    count = record.items.size();
    trailer = count - TbTrailerItems;
    bw_report::checks++;
    if (count < TbHeaderItems + TbTrailerItems || count % 2 != 0) begin
      fail(record, $sformatf("record of %0d items is too short or not whole beats", count));
      return;
    end

    // Check the CRC with an independent bitwise CRC-32
    bw_report::check(tb_crc32_items(record.items, count - 1) == record.items[count-1], $sformatf(
                     "uplink %0d: record CRC-32 %08h, expected %08h",
                     record.uplink,
                     record.items[count-1],
                     tb_crc32_items(
                         record.items, count - 1
                     )
                     ));

    // Refuse any other record type or format
    if (record.items[0][31:16] != {4'hF, 4'h0, TbRecordFormat}) begin
      fail(record, $sformatf("H0 %08h is not a slice record header of format 3", record.items[0]));
      return;
    end

    // Decode the header and trailer
    epoch = record.items[0][15:0];
    id = record.items[1];
    start = {record.items[3][15:0], record.items[2]};
    header_flags = record.items[4][7:0];
    flags = record.items[trailer][7:0];
    uncorrectable = record.items[trailer+2][23:0];
    corrected = record.items[trailer+3][23:0];
    dead_mask = record.items[trailer+5][23:0];
    bw_report::check(
        record.items[3][31:16] == 0 && record.items[4][27:21] == 0 &&
                     record.items[5][31:24] == 0 && record.items[6] == 0 &&
                     record.items[7] == 0 && header_flags[7:6] == 0,
        $sformatf(
        "slice %0d: H6 %08h, H7 %08h, or reserved fields, before or H4 flags 6 and 7 not zero",
        id,
        record.items[6],
        record.items[7]
        ));
    bw_report::check(
        record.items[trailer][31:8] == {4'hE, 20'h0} && record.items[trailer+2][31:24] == 0 &&
                     record.items[trailer+3][31:24] == 0 && record.items[trailer+4][31:24] == 0 &&
                     record.items[trailer+5][31:24] == 0,
        $sformatf(
        "slice %0d: T0 %08h or reserved bits of T2 to T5 set", id, record.items[trailer]));
    bw_report::check((header_flags[5:0] & ~flags[5:0]) == 0, $sformatf(
                     "slice %0d: H4 flags %02h are not a subset of T0 flags %02h",
                     id,
                     header_flags,
                     flags
                     ));
    if (debug_records != 0) begin
      debug_records--;
      $display("[%0d] record slice %0d on uplink %0d, %0d items, flags %02h to %02h, dead %06h",
               record.last_cycle, id, record.uplink, count, header_flags, flags, dead_mask);
    end

    // Restart the order check at each START, because slice IDs rise only within a run
    if (run != order_run) begin
      foreach (have_last_id[u]) have_last_id[u] = 0;
      order_run = run;
    end

    // Check slice order on this uplink
    if (have_last_id[record.uplink])
      bw_report::check(
          tb_id_after(id, last_id[record.uplink]), $sformatf(
          "uplink %0d: slice %0d after slice %0d", record.uplink, id, last_id[record.uplink]));
    last_id[record.uplink] = id;
    have_last_id[record.uplink] = 1;

    if (run == null) begin
      fail(record, $sformatf("slice %0d emitted with no run", id));
      return;
    end
    k = int'(id - run.first_id);
    if (k < 0 || k > run.newest) begin
      fail(record, $sformatf(
           "slice %0d is outside the slices the model opened (0 to %0d)", id, run.newest));
      return;
    end
    if (run.seen.exists(k)) fail(record, $sformatf("slice %0d emitted twice", id));
    run.seen[k] = 1;
    run.records++;
    set = model.set_of(k);
    if (flags[0]) run.truncated[k] = 1;

    // Leave records with injected errors to their own checker
    if (exempt.exists(k)) return;

    // The trailer leaves only after the close
    if (!run.close_cycle.exists(k)) begin
      fail(record, $sformatf("slice %0d emitted before it closed", id));
      return;
    end

    // A record whose first beat came before the model's close was dispatched
    // early. The model moves a forced close back to the slice's earliest
    // opening, so there only a header without the forced flag tells. One that
    // started well after the close knew every flag at its start.
    early = flags[2] ? !header_flags[2] : record.first_cycle < run.close_cycle[k];
    run.record_early[k] = early;
    if (early) early_records++;
    if (!early && run.close_reason[k] != CLOSE_FORCED && !run.admission_either.exists(k) &&
        run.close_cycle[k] + model.depth_close_allowance_cycles +
        model.tracker_latency_cycles < record.first_cycle)
      bw_report::check(header_flags[5:0] == flags[5:0], $sformatf(
                       "slice %0d: H4 flags %02h, T0 flags %02h, but the record started late",
                       id,
                       header_flags,
                       flags
                       ));

    // Compare the close reason and the dead links with the model
    check_reason(record, run, k, flags);
    if (run.reclosed.exists(k)) check_reclosed(record, run, k, flags, dead_mask);
    run.record_reason[k] = reason_of(flags);
    if (closes.exists(run.record_reason[k])) closes[run.record_reason[k]]++;
    else closes[run.record_reason[k]] = 1;
    if (early) begin
      if (early_closes.exists(run.record_reason[k])) early_closes[run.record_reason[k]]++;
      else early_closes[run.record_reason[k]] = 1;
    end
    run.record_dead[k] = dead_mask;
    run.dead_either[k] |= model.late_readmits(k) | model.deferred_deaths(k, record.last_cycle);
    bw_report::check(
        (dead_mask & ~run.dead_either[k]) == (run.dead_at_close[k] & ~run.dead_either[k]),
        $sformatf(
        "slice %0d: T5 dead at close %06h, expected %06h (either on %06h)",
        id,
        dead_mask,
        run.dead_at_close[k],
        run.dead_either[k]
        ));
    truncated_late = flags[0] && !header_flags[0];
    if (flags[0]) begin
      run.truncated[k] = 1;
      if (!allow_truncation) fail(record, $sformatf("slice %0d is truncated", id));
    end
    if (truncated_late) truncated_late_records++;
    bw_report::check((flags[5:4] & ~unchecked_flags[5:4]) == 0, $sformatf(
                     "slice %0d: event flags in %02h", id, flags));
    bw_report::check(epoch == 16'(model.epoch_of(k)), $sformatf(
                     "slice %0d: epoch %0d, expected %0d", id, epoch, model.epoch_of(k)));
    bw_report::check(start == model.slice_start(k), $sformatf(
                     "slice %0d: start %0h, expected %0h", id, start, model.slice_start(k)));
    bw_report::check(
        record.items[4][31] == 0 && record.items[4][30:28] == 3'(set.uplinks) &&
                     record.items[4][20:8] == 13'(set.slice_ticks),
        $sformatf(
        "slice %0d: H4 %08h, expected mode 0, %0d uplinks, %0d ticks",
        id,
        record.items[4],
        set.uplinks,
        set.slice_ticks
        ));
    bw_report::check(
        record.items[5][23:0] == set.link_mask, $sformatf(
        "slice %0d: link mask %06h, expected %06h", id, record.items[5][23:0], set.link_mask));
    bw_report::check((dead_mask & ~set.link_mask) == 0, $sformatf(
                     "slice %0d: dead links %06h outside the mask", id, dead_mask));
    bw_report::check(record.uplink < set.uplinks, $sformatf(
                     "slice %0d on uplink %0d of %0d", id, record.uplink, set.uplinks));

    // Compare the error masks with the errors injected
    bw_report::check(
        flags[7] == (uncorrectable != 0) && flags[6] == (corrected != 0), $sformatf(
        "slice %0d: T0 flags %02h with uncorrectable %06h and corrected %06h",
        id,
        flags,
        uncorrectable,
        corrected
        ));
    if (!allow_ecc_errors) begin
      expected_uncorrectable = injected_uncorrectable.exists(k) ? injected_uncorrectable[k] : '0;
      expected_corrected = injected_corrected.exists(k) ? injected_corrected[k] : '0;
      bw_report::check(
          uncorrectable == expected_uncorrectable && corrected == expected_corrected, $sformatf(
          "slice %0d: ECC errors reported (T2 %06h, T3 %06h), injected %06h and %06h",
          id,
          uncorrectable,
          corrected,
          expected_uncorrectable,
          expected_corrected
          ));
    end

    // Walk the link blocks, which come in any order and name their link
    position = TbHeaderItems;
    blocks = 0;
    total_hits = 0;
    largest_block = 0;
    block_mask = 0;
    while (position < trailer) begin
      bit [31:0] control;
      int link;
      int hits_in_block;
      control = record.items[position];
      if (control[31:28] != 4'hC) begin
        fail(record, $sformatf(
             "slice %0d: item %0d (%08h) is not a link block", id, position, control));
        return;
      end
      link = control[20:16];
      hits_in_block = control[15:0];
      bw_report::check(control[27:24] == 0 && control[23:21] == 0 && link < 24, $sformatf(
                       "slice %0d: block control item %08h has flags, a dead bit or a bad link",
                       id,
                       control
                       ));
      if (link >= 24) begin
        fail(record, $sformatf("slice %0d: block for link %0d", id, link));
        return;
      end
      if (block_mask[link]) fail(record, $sformatf("slice %0d: link %0d has two blocks", id, link));
      if (hits_in_block == 0 && !uncorrectable[link])
        fail(record, $sformatf("slice %0d: empty block for link %0d", id, link));
      block_mask[link] = 1;
      blocks++;
      if (position + 1 + hits_in_block > trailer) begin
        fail(record, $sformatf("slice %0d: link %0d block runs into the trailer", id, link));
        return;
      end
      check_block(record, run, k, link, position + 1, hits_in_block, uncorrectable[link],
                  truncated_late);
      total_hits += hits_in_block;
      if ((hits_in_block + 2) / 2 > largest_block) largest_block = (hits_in_block + 2) / 2;
      position += 1 + hits_in_block;
      if (position % 2 != 0) begin
        bw_report::check(record.items[position] == 32'hD000_0000, $sformatf(
                         "slice %0d: pad item %08h after link %0d", id, record.items[position], link
                         ));
        position++;
      end
    end
    bw_report::check(position == trailer, $sformatf("slice %0d: trailer misplaced", id));

    // Links with hits that must have been placed but have no block, and the
    // hits of links without a block, which a late truncation discards
    unsent_hits = 0;
    if (model.slice_hits.exists(k)) begin
      int unsigned missing[24];
      tb_time_t first_missing[24];
      int unsigned faults;
      for (int j = 0; j < model.slice_hits[k].size(); j++) begin
        tb_hit_t hit;
        hit = model.hits[model.slice_hits[k][j]];
        if (block_mask[hit.link] || !set.link_mask[hit.link]) continue;
        unsent_hits++;
        if (!flags[0] && model.must_place_hit(hit, k, hit.link) &&
            hit.commit_cycle < record.last_cycle && !allow_overflow_loss) begin
          if (missing[hit.link] == 0) first_missing[hit.link] = hit.tick_time;
          missing[hit.link]++;
        end
      end

      // Report each link once, and count every hit it misses
      foreach (missing[l]) begin
        if (missing[l] == 0) continue;
        block_fault(record, faults, $sformatf(
                    "slice %0d: link %0d has no block but %0d of its hits are missing, the first at %0h",
                    id,
                    l,
                    missing[l],
                    first_missing[l]
                    ));
        bw_report::errors += missing[l] - 1;
      end
    end

    // Check the hit count, which a truncation extends by the hits discarded
    if (!flags[0])
      bw_report::check(record.items[trailer+1] == total_hits, $sformatf(
                       "slice %0d: T1 %0d, expected %0d hits",
                       id,
                       record.items[trailer+1],
                       total_hits
                       ));
    else if (header_flags[0]) begin
      bw_report::check(blocks == 0, $sformatf("slice %0d truncated at its start has blocks", id));
      bw_report::check(
          record.items[trailer+1] <=
                       (model.slice_hits.exists(k) ? model.slice_hits[k].size() : 0),
          $sformatf(
          "truncated slice %0d: T1 %0d is more than the hits sent for it",
          id,
          record.items[trailer+1]
          ));
    end else
      bw_report::check(
          record.items[trailer+1] >= total_hits &&
                       record.items[trailer+1] <= total_hits + unsent_hits,
          $sformatf(
          "slice %0d truncated after its start: T1 %0d, expected %0d sent plus up to %0d discarded",
          id,
          record.items[trailer+1],
          total_hits,
          unsent_hits
          ));

    // Check the trailer masks and counts against the blocks
    bw_report::check((uncorrectable & ~block_mask) == 0 && (corrected & ~block_mask) == 0,
                     $sformatf("slice %0d: error masks name links without a block", id));
    bw_report::check(
        record.items[trailer+4][23:0] == block_mask, $sformatf(
        "slice %0d: T4 block mask %06h, blocks seen %06h",
        id,
        record.items[trailer+4],
        block_mask
        ));
    bw_report::check(record.items[trailer+6] == {epoch, 8'h0, 8'(blocks)}, $sformatf(
                     "slice %0d: T6 %08h, expected epoch %0d and %0d blocks",
                     id,
                     record.items[trailer+6],
                     epoch,
                     blocks
                     ));
    hit_items += total_hits;

    // Measure latency from the slice's final tick to the tick of the last beat
    begin
      longint latency;
      longint limit;
      latency = longint'(record.last_tick) - longint'(start + set.slice_ticks - 1);
      limit   = longint'((set.window + 4) * set.slice_ticks);
      latencies.push_back(latency);
      run.record_latency[k] = latency;
      if (latency > worst_latency) begin
        worst_latency = latency;
        worst_latency_slice = k;
      end
      if (check_latency && run.closed_by_stop.exists(k) == 0)
        bw_report::check(latency <= limit, $sformatf(
                         "slice %0d: latency %0d ticks, limit %0d", id, latency, limit));
    end

    // Keep when and where the record went, for the close delay and the bounds
    run.record_first[k] = record.first_cycle;
    run.record_last[k] = record.last_cycle;
    run.record_uplink[k] = record.uplink;
    run.record_largest_block[k] = largest_block;
    run.record_beats[k] = count / 2;
  endfunction

  // Measure from the cycle a slice could close, or its uplink or the record
  // before it became free if later, to its first beat, and check the worst
  function void check_close_delays(bw_run_info run);
    longint limit;
    limit = longint'(model.tracker_latency_cycles + record_start_allowance_cycles);
    foreach (run.record_first[k]) begin
      longint delay;
      longint unsigned ready;
      if (run.closed_by_stop.exists(k)) continue;
      ready = run.close_cycle[k];
      if (run.record_first.exists(k - 1) && run.record_first[k-1] > ready)
        ready = run.record_first[k-1];
      foreach (run.record_first[j])
      if (j != k && run.record_uplink[j] == run.record_uplink[k] &&
          run.record_first[j] < run.record_first[k] && run.record_last[j] + 1 > ready)
        ready = run.record_last[j] + 1;
      delay = longint'(run.record_first[k]) - longint'(ready);
      if (delay > worst_close_delay) begin
        worst_close_delay = delay;
        worst_close_delay_slice = k;
      end
      if (check_close_delay)
        bw_report::check(delay <= limit, $sformatf(
                         "slice %0d: record started %0d cycles after it could, limit %0d",
                         run.first_id + k,
                         delay,
                         limit
                         ));
    end
  endfunction

  // Report a fault of one block, printing only the first few of them
  protected function void block_fault(bw_record record, inout int unsigned faults,
                                     input string message);
    faults++;
    if (faults <= BlockLinesPrinted) fail(record, message);
    else bw_report::errors++;
  endfunction

  // Tell whether a hit item carries a sent hit, its time taken from the slice start
  protected function bit same_hit(bit [31:0] item, tb_time_t start, int index);
    return item[30:19] == 12'(model.hits[index].tick_time - start) &&
        item[18:0] == model.hits[index].payload;
  endfunction

  // Name where a hit item that matches none of the block's open hits came from:
  // an earlier hit of the block, a hit of the link in the slice before or after, or
  // a hit of another link in this slice
  protected function string misplaced_as(int k, int link, bit [31:0] item, int candidates[$],
                                         int cursor);
    tb_time_t start;
    start = model.slice_start(k);
    for (int c = 0; c < cursor; c++)
    if (same_hit(item, start, candidates[c]))
      return model.hits[candidates[c]].found ? "repeats an earlier hit" : "is out of order";
    for (int j = k - 1; j <= k + 1; j++) begin
      if (!model.slice_hits.exists(j)) continue;
      foreach (model.slice_hits[j][i]) begin
        int index;
        index = model.slice_hits[j][i];
        if (j != k && model.hits[index].link == link && same_hit(item, start, index))
          return $sformatf("belongs to slice %0d", model.run.first_id + j);
        if (j == k && model.hits[index].link != link && same_hit(item, start, index))
          return $sformatf("belongs to link %0d", model.hits[index].link);
      end
    end
    return "";
  endfunction

  // Match one block's hits in order against the hits sent for that slice and
  // link, and report every hit missing, extra or misplaced. A block with an
  // uncorrectable error may end in pads that stand in for hits, and is not
  // matched past a hit it does not hold. A block of a slice truncated after
  // its record started holds the hits stored before the truncation, so it
  // may lack the link's last hits.
  protected function void check_block(bw_record record, bw_run_info run, int k, int link,
                                      int first, int count, bit uncorrectable, bit truncated_late);
    int candidates[$];
    int cursor;
    int unsigned faults;
    int unsigned missing;
    int unsigned extra;
    int unsigned misplaced;
    tb_time_t start;
    bit [31:0] id;
    id = run.first_id + k;
    start = model.slice_start(k);
    if (!model.in_mask(k, link)) begin
      fail(record, $sformatf("slice %0d: block for masked link %0d", id, link));
      return;
    end
    if (model.slice_hits.exists(k))
      for (int j = 0; j < model.slice_hits[k].size(); j++)
      if (model.hits[model.slice_hits[k][j]].link == link)
        candidates.push_back(model.slice_hits[k][j]);
    cursor = 0;
    for (int i = 0; i < count; i++) begin
      bit [31:0] item;
      int match;
      string origin;
      item = record.items[first+i];
      if (uncorrectable && item == 32'hD000_0000) begin
        for (int j = i; j < count; j++)
        bw_report::check(record.items[first+j] == 32'hD000_0000, $sformatf(
                         "slice %0d link %0d: hit item after a pad", id, link));
        break;
      end
      if (item[31]) begin
        extra++;
        block_fault(record, faults, $sformatf(
                    "slice %0d link %0d: item %08h is not a hit", id, link, item));
        continue;
      end

      // Find the item among the hits not matched yet
      match = -1;
      for (int c = cursor; c < candidates.size(); c++)
      if (same_hit(item, start, candidates[c])) begin
        match = c;
        break;
      end

      if (match >= 0) begin
        // Hits passed over must be missing where the model requires them
        for (int c = cursor; c < match; c++) begin
          tb_hit_t hit;
          hit = model.hits[candidates[c]];
          if (uncorrectable || allow_overflow_loss || !model.must_place_hit(hit, k, link))
            continue;
          missing++;
          block_fault(record, faults, $sformatf(
                      "slice %0d link %0d: hit at %0h (tick %0d) missing",
                      id,
                      link,
                      hit.tick_time,
                      hit.tick_time - start
                      ));
        end
        model.hits[candidates[match]].found = 1;
        cursor = match + 1;
        continue;
      end

      // Stop matching a block with an uncorrectable error at a hit it does not hold
      if (uncorrectable) begin
        cursor = candidates.size();
        continue;
      end

      // Tell a misplaced hit from one that was never sent
      origin = misplaced_as(k, link, item, candidates, cursor);
      if (origin == "") begin
        extra++;
        block_fault(record, faults, $sformatf(
                    "slice %0d link %0d: hit item %08h was not sent", id, link, item));
      end else begin
        misplaced++;
        block_fault(record, faults, $sformatf(
                    "slice %0d link %0d: hit item %08h %s", id, link, item, origin));
      end
    end

    // Hits after the last one matched
    while (cursor < candidates.size() && !uncorrectable && !allow_overflow_loss &&
           !truncated_late) begin
      tb_hit_t hit;
      hit = model.hits[candidates[cursor]];
      cursor++;
      if (hit.commit_cycle < record.last_cycle && model.must_place_hit(hit, k, link)) begin
        missing++;
        block_fault(record, faults, $sformatf(
                    "slice %0d link %0d: hit at %0h (tick %0d) missing",
                    id,
                    link,
                    hit.tick_time,
                    hit.tick_time - start
                    ));
      end
    end
    if (faults > 1)
      $display(
          "[%0d] slice %0d link %0d: %0d hits missing, %0d extra and %0d misplaced, %0d sent and %0d in the block",
          record.last_cycle,
          id,
          link,
          missing,
          extra,
          misplaced,
          candidates.size(),
          count
      );
  endfunction
endclass
