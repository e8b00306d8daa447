// Admission, ECC reporting and interrupt checks

// Registers of admission control, ECC and interrupts
class bw_adm_reg;
  localparam bit [11:0] Status = 12'h00C;
  localparam bit [11:0] PagesUsed = 12'h080;
  localparam bit [11:0] PagesFree = 12'h084;
  localparam bit [11:0] PagesLost = 12'h088;
  localparam bit [11:0] PagesPeak = 12'h08C;
  localparam bit [11:0] HoldLinks = 12'h094;
  localparam bit [11:0] NewestSlice = 12'h07C;
  localparam bit [11:0] EccCorrected = 12'h188;
  localparam bit [11:0] EccUncorrectable = 12'h18C;
  localparam bit [11:0] EccLastPage = 12'h190;
  localparam bit [11:0] IrqStatus = 12'h1A0;
  localparam bit [11:0] IrqEnable = 12'h1A4;
  localparam bit [11:0] IrqPending = 12'h1A8;
  localparam bit [11:0] OverloadEntries = 12'h1C0;
  localparam bit [11:0] HoldCycles = 12'h1C4;
  localparam bit [11:0] SlicesTruncated = 12'h1C8;
  localparam bit [11:0] ForcedCloses = 12'h1CC;

  // Interrupt causes
  localparam int CauseEccCorrected = 3;
  localparam int CauseEccUncorrectable = 4;
  localparam int CauseRxError = 5;
  localparam int CausePagesLost = 7;
  localparam int CauseOverload = 9;
endclass

// Requests to the page RAM probes, which flip bits in the macros' storage
class bw_adm_ram;
  static int unsigned probes;
  static int unsigned request_bank;
  static bit request_descriptor;
  static int unsigned request_column;
  static int unsigned request_row;
  static int unsigned request_bit;
  static event request;
  static int unsigned served;

  // Rows written in the first data column, in order, as {bank, row}
  static bit [12:0] page_writes[$];

  // Flip one stored bit of the row that holds page
  static task flip(bit [12:0] page, bit descriptor, int unsigned column, int unsigned position);
    int unsigned served_before;
    served_before = served;
    request_bank = page[12:11];
    request_row = page[10:0];
    request_descriptor = descriptor;
    request_column = column;
    request_bit = position;
    ->request;
    #1ps;
    bw_report::check(served == served_before + 1, $sformatf(
                     "RAM probe did not flip bit %0d of page %0d (%0d probes bound)", position,
                     page, probes));
  endtask
endclass

// The HOLD rule for one cycle, from the state of the cycle before
class bw_hold_rule;
  localparam bit [23:0] AllLinks = 24'hFF_FFFF;

  // Links that overload holds
  static function bit [23:0] required(bit overload, bit hold_policy, bit drainable,
                                      bit [23:0] passed_or_waiting);
    if (!overload || !hold_policy) return '0;
    if (drainable) return AllLinks;
    return passed_or_waiting;
  endfunction
endclass

// One record as the uplink carried it, decoded in format 3
class bw_adm_record;
  int unsigned uplink;
  bit [31:0] items[$];
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  bit well_formed;
  bit [31:0] id;
  bit [15:0] epoch;
  bit [7:0] header_flags;
  bit [7:0] flags;
  bit [23:0] block_mask;
  bit [31:0] hit_total;
  bit [23:0] uncorrectable_links;
  bit [23:0] corrected_links;
  bit [23:0] dead_links;
  int unsigned blocks;

  // Decode header and the four-beat trailer
  function void decode();
    int count;
    int trailer;
    count = items.size();
    trailer = count - TbTrailerItems;
    well_formed = count >= TbHeaderItems + TbTrailerItems && count % 2 == 0 &&
        items[0][31:28] == 4'hF && items[0][23:16] == TbRecordFormat &&
        items[trailer][31:28] == 4'hE;
    if (!well_formed) return;
    epoch = items[0][15:0];
    id = items[1];
    header_flags = items[4][7:0];
    flags = items[trailer][7:0];
    hit_total = items[trailer+1];
    uncorrectable_links = items[trailer+2][23:0];
    corrected_links = items[trailer+3][23:0];
    block_mask = items[trailer+4][23:0];
    dead_links = items[trailer+5][23:0];
    blocks = items[trailer+6][7:0];
  endfunction
endclass

// Prediction of admission control from the model's hits and the records seen.
// Pages are bounded from above by ceil(hits / 16) for every slice and link not
// yet released, plus the ready queue, because the exact cycle of each page
// allocation and release is set by the block. The block's newest open slice is
// bounded from below by the records that have ended and the slots released,
// because overload stays set while items wait beyond it.
typedef class bw_adm_hook;

class bw_adm_monitor;
  bw_env env;
  string name;

  // Settings
  longint unsigned release_margin = 3000;
  int unsigned page_slack = 40;
  bit expect_no_truncation;
  bit expect_no_forced_close = 1;
  bit expect_overload;
  bit expect_hold;
  bit expect_no_overload;
  bit verbose = 1;

  // Records seen on the uplinks
  protected bw_adm_record current[4];
  bw_adm_record records[$];
  bit [31:0] last_id[4];
  bit have_last_id[4];
  int record_of_slice[int];
  int unsigned truncated_records;
  int unsigned forced_records;
  int unsigned corrected_records;
  int unsigned uncorrectable_records;
  int unsigned malformed_records;

  // Hold as seen on the pins
  longint unsigned hold_cycles;
  int unsigned hold_rises;
  bit [23:0] hold_links_seen;
  bit [23:0] last_hold;
  longint unsigned hold_bad_policy;
  longint unsigned hold_without_pressure;
  longint unsigned hold_short_of_all;
  int unsigned hold_rises_draining;
  int unsigned wait_hold_rises;

  // A rise from no hold that the wait estimate has not seen yet. The estimate
  // is taken once per tick from the links' accepted times, so it can see a
  // wait up to two ticks after the block does.
  localparam int unsigned WaitLateCycles = 30;
  protected bit [23:0] late_rise_links;
  protected longint unsigned late_rise_cycle;
  int unsigned overload_reads_draining;
  int newest_read = -1;
  protected bw_run_info newest_run;
  protected int unsigned pressure_gap;
  int unsigned hold_after_overload_reads;

  // Hold seen on every cycle of one register read
  protected bit watching_read;
  protected bit [23:0] read_hold_any;
  protected bit [23:0] read_hold_all;
  protected bit read_hold_raised;
  protected bit read_hold_clear;

  // A link held when overload clears stays held while its receiver holds more
  // than 12 entries. With all 24 receivers full the router needs 1,536 cycles to
  // drain them at two items per cycle.
  localparam int unsigned ReceiverDrainCycles = 1536;

  // Page and slot bounds, one sample per tick
  protected int hits_scanned;
  protected int unsigned link_hits[longint];
  protected int unsigned slice_pages[int];
  protected longint unsigned release_due[int];
  protected bit released[int];
  protected int oldest_unreleased;
  protected bw_run_info pages_run;
  int pages_upper;
  int pages_upper_peak;
  int slots_upper_peak;
  bit may_overload;
  longint unsigned sample_cycles[$];
  int page_samples[$];
  int slot_samples[$];
  bit overload_samples[$];
  bit forcible_samples[$];
  int unsigned violations;

  // Catch-up after a stall: last beats seen, the newest open slice's lower
  // bound, and the latest hit that may have been dropped while waiting
  protected int started_slices[$];
  protected longint unsigned started_cycles[$];
  protected int started_highest = -1;
  protected tb_time_t link_hit_time[24];
  protected bit link_hit_seen[24];
  // Page bound changes per slice, and the forced closes to judge once every
  // record is known
  protected longint unsigned page_event_cycles[$];
  protected int page_event_slices[$];
  protected int page_event_deltas[$];
  protected int forced_slices[$];
  int untruncated_page_peak = 8192;
  protected longint unsigned forced_from[$];
  protected longint unsigned forced_until[$];

  int newest_lower;
  bit may_wait;
  protected bit wait_seen[24];
  protected longint unsigned wait_seen_cycle[24];
  bit may_force;
  bit drop_possible;
  tb_time_t drop_time_upper;
  longint unsigned catch_up_cycles;
  longint unsigned wait_cycles;

  // Receiver entries while links wait under TRUNCATE. Every hit and idle word
  // sent counts as an entry, and the bound falls by one entry a tick only while
  // the link surely does not wait, below the router's least service of 1.25.
  localparam int unsigned WaitFullEntries = 96;
  protected int unsigned receiver_words[24];

  // Idles each front end has sent since the monitor started
  int unsigned idle_words[24];
  protected int unsigned receiver_upper[24];
  longint unsigned full_wait_cycles;

  function new(bw_env env);
    bw_adm_hook hook;
    this.env  = env;
    this.name = env.name;
    pages_upper = 16;
    hook = new(this);
    env.add_hook(hook);
  endfunction

  // Sample the pins in every cycle, after the environment's step, until the
  // end of the test
  task start();
    fork
      sample_loop();
    join_none
  endtask

  // Show every admission failure, even past the error print limit
  protected function void fail(string message);
    violations++;
    bw_report::error($sformatf("admission: %s", message));
    if (bw_report::errors > bw_report::max_printed)
      $display("[%0d] %s: admission: %s", env.clock.cycle, name, message);
  endfunction

  protected task sample_loop();
    forever begin
      @(env.stepped);
      if (watching_read) watch_hold();
      sample_hold();
      sample_uplinks();
      if (env.clock.phase == 0) sample_pages();
    end
  endtask

  // Slot reserve assumed for the slot condition of overload
  function int unsigned slot_reserve(int k);
    tb_param_set_t set;
    set = env.model.set_of(k);
    return 80 / set.slice_ticks + 3;
  endfunction

  // Check hold against policy, pressure and the drain state. A link that rises
  // while a closed slice surely holds pages must rise with every other link.
  protected function void sample_hold();
    bw_run_info run;
    bit [23:0] hold;
    bit [23:0] previous;
    bit any_hold_policy;
    bit draining;
    hold = env.phy.hold;
    previous = last_hold;
    if (env.clock.core_in_reset || !env.ctl.rst_n ||
        env.clock.cycle < env.reset_release_cycle + 20) begin
      last_hold = '0;
      return;
    end
    if (hold != 0) hold_cycles++;
    if (hold != 0 && last_hold == 0) hold_rises++;
    hold_links_seen |= hold;
    last_hold = hold;
    if (hold == 0) begin
      pressure_gap = 0;
      return;
    end
    run = env.model.run;
    if (run == null) begin
      hold_without_pressure++;
      return;
    end

    // Take the policy from every slice that may be the newest open one, and
    // from a commit to HOLD that may be armed
    any_hold_policy = env.model.hold_commit_armed();
    for (int k = first_newest(run); k <= last_newest(run); k++)
    if (env.model.set_of(k).policy == 1'b0) any_hold_policy = 1;
    if (!any_hold_policy) hold_bad_policy++;

    // A link that may wait beyond the window can be held on its own, without
    // overload. Allow the rise for a few ticks after the wait was last possible,
    // and the hold for as long as its receiver may take to drain.
    if (previous == 0 && hold != 0 && !all_waited_since(hold, 45)) begin
      late_rise_links = hold;
      late_rise_cycle = env.clock.cycle;
    end
    if ((hold & ~previous) != 0 && all_waited_since(hold & ~previous, 45)) begin
      if (previous == 0) wait_hold_rises++;
      if (!may_overload) begin
        pressure_gap = 0;
        return;
      end
    end
    if (!may_overload && all_waited_since(hold, 45 + ReceiverDrainCycles)) begin
      pressure_gap = 0;
      return;
    end

    // Otherwise only overload raises a link, and then on every link while a
    // slice can drain. The passed and waiting links are not known here, so a
    // rise with nothing surely draining is taken as it is.
    if ((hold & ~previous) != 0) begin
      draining = drain_sure();
      if (draining) hold_rises_draining++;
      if (hold != bw_hold_rule::required(1'b1, 1'b1, draining, hold) &&
          !all_waited_since(hold & ~previous, 45)) begin
        hold_short_of_all++;
        if (hold_short_of_all <= 3)
          fail($sformatf("fe_hold rose to %06h from %06h while a closed slice holds pages",
                         hold, previous));
      end
    end

    if (!may_overload) pressure_gap++;
    else pressure_gap = 0;
    if ((hold & ~previous) != 0 && pressure_gap > 30) hold_without_pressure++;
    else if (pressure_gap > 30 + ReceiverDrainCycles) hold_without_pressure++;
  endfunction

  // Bound the slices that may be the newest open one. Once a stopped run has
  // released every slice, the newest slice it opened still gives the policy
  // and masks, because no later slice opens.
  protected function int last_newest(bw_run_info run);
    return (oldest_unreleased - 1 > run.newest + 1) ? oldest_unreleased - 1 : run.newest + 1;
  endfunction

  protected function int first_newest(bw_run_info run);
    return (oldest_unreleased < last_newest(run)) ? oldest_unreleased : last_newest(run);
  endfunction

  // Links that may have waited beyond the window within the last cycles. A
  // link whose receiver overflowed may wait until the end of the run.
  protected function bit [23:0] waited_since(longint unsigned cycles);
    bit [23:0] links;
    links = env.model.overflowed;
    for (int l = 0; l < 24; l++)
    if (wait_seen[l] && wait_seen_cycle[l] + cycles >= env.clock.cycle) links[l] = 1'b1;
    return links;
  endfunction

  // Tell whether every one of the links may have waited within the last cycles
  protected function bit all_waited_since(bit [23:0] links, longint unsigned cycles);
    return (links & waited_since(cycles)) == links;
  endfunction

  // A closed slice surely holds a page chain while its record, already past a
  // link block, has not ended. The slice is surely closed when it lies a whole
  // window behind a NEWEST_SLICE value already read. Runs with a TRUNCATE epoch
  // are left out, because a slice truncated at its open holds no page.
  function bit drain_sure();
    bw_run_info run;
    int widest;
    run = env.model.run;
    if (run == null || run != newest_run || newest_read < 0) return 0;
    widest = 0;
    foreach (run.sets[e]) begin
      if (run.sets[e].policy == 1'b1) return 0;
      if (int'(run.sets[e].window) > widest) widest = run.sets[e].window;
    end
    for (int u = 0; u < 4; u++) begin
      int k;
      if (current[u] == null || current[u].items.size() < TbHeaderItems + 2) continue;
      if (current[u].items[0][31:24] != 8'hF0) continue;
      if (current[u].items[TbHeaderItems][31:28] != 4'hC) continue;
      k = int'(current[u].items[1] - run.first_id);
      if (k >= 0 && k + widest <= newest_read) return 1;
    end
    return 0;
  endfunction

  // Collect beats into records and decode each whole one
  protected function void sample_uplinks();
    for (int u = 0; u < 4; u++) begin
      if (env.clock.core_in_reset || !env.ctl.rst_n) begin
        current[u] = null;
        continue;
      end
      if (!(env.up.tvalid[u] && env.up.tready[u])) continue;
      if (current[u] == null) begin
        current[u] = new();
        current[u].uplink = u;
        current[u].first_cycle = env.clock.cycle;
      end
      current[u].items.push_back(env.up.tdata[u][31:0]);
      current[u].items.push_back(env.up.tdata[u][63:32]);
      if (current[u].items.size() == 6 && current[u].items[4][2])
        note_forced_close(current[u].items[0], current[u].items[1]);
      if (env.up.tlast[u]) begin
        current[u].last_cycle = env.clock.cycle;
        note_record_closed(current[u]);
        record_done(current[u]);
        current[u] = null;
      end
    end
  endfunction

  protected function void record_done(bw_adm_record record);
    bw_run_info run;
    int k;
    record.decode();
    records.push_back(record);
    run = env.model.run;

    // Release the slice's pages in the bound whatever the trailer looks like
    if (run != null && record.items[0][31:28] == 4'hF) begin
      k = int'(record.items[1] - run.first_id);
      release_due[k] = record.last_cycle + release_margin;
    end
    if (!record.well_formed) begin
      malformed_records++;
      if (malformed_records <= 3)
        fail($sformatf("uplink %0d: record of %0d items has no format-3 header or trailer",
                       record.uplink, record.items.size()));
      return;
    end
    if (run == null) return;
    record_of_slice[k] = records.size() - 1;
    if (record.flags[0]) truncated_records++;
    if (record.flags[2]) forced_records++;
    if (record.flags[6]) corrected_records++;
    if (record.flags[7]) uncorrectable_records++;
    check_record(record, k);
  endfunction

  // A slice whose record has ended is closed in the block. A record can start
  // before its slice closes, so only its last beat says so.
  protected function void note_record_closed(bw_adm_record record);
    bw_run_info run;
    run = env.model.run;
    if (run == null || record.items[0][31:28] != 4'hF) return;
    started_slices.push_back(int'(record.items[1] - run.first_id));
    started_cycles.push_back(record.last_cycle);
  endfunction

  // A forced close ends a slice early, so its later hits may be stale. Close the
  // slice in the model at the earliest cycle it could have opened, before the
  // scoreboard sees the record. The header shows the flag only when the close
  // came before the record started, so the trailer is looked at too.
  function void note_forced_close(bit [31:0] header, bit [31:0] id);
    bw_run_info run;
    int k;
    run = env.model.run;
    if (run == null || header[31:28] != 4'hF) return;
    k = int'(id - run.first_id);
    if (k < 0 || k > run.newest) return;
    env.model.admission_close(k, opening_lower_bound(k, env.model.set_of(k)));
  endfunction

  // Check flags, trailer masks and truncation against the prediction
  protected function void check_record(bw_adm_record record, int k);
    tb_param_set_t set;
    longint unsigned from_cycle;
    int max_pages;
    int max_slots;
    bit overload;
    bit forcible;
    int sent;
    bit [31:0] id;
    id = record.id;
    set = env.model.set_of(k);
    sent = 0;
    if (env.model.slice_hits.exists(k)) sent = env.model.slice_hits[k].size();

    // Header flags are a subset of the trailer flags, and ECC bits come only from reading
    bw_report::check((record.header_flags & ~record.flags) == 0 && record.header_flags[7:6] == 0,
                     $sformatf("slice %0d: H4 flags %02h against T0 flags %02h", id,
                               record.header_flags, record.flags));
    bw_report::check(record.flags[6] == (record.corrected_links != 0), $sformatf(
                     "slice %0d: flag 6 is %0d with T3 %06h", id, record.flags[6],
                     record.corrected_links));
    bw_report::check(record.flags[7] == (record.uncorrectable_links != 0), $sformatf(
                     "slice %0d: flag 7 is %0d with T2 %06h", id, record.flags[7],
                     record.uncorrectable_links));
    bw_report::check(((record.uncorrectable_links | record.corrected_links) & ~record.block_mask)
                     == 0, $sformatf("slice %0d: T2 %06h or T3 %06h names a link without a block",
                                     id, record.uncorrectable_links, record.corrected_links));
    bw_report::check(record.blocks == $countones(record.block_mask), $sformatf(
                     "slice %0d: T6 counts %0d blocks, T4 %06h", id, record.blocks,
                     record.block_mask));

    // A slice truncated before its record started has no blocks, and a
    // truncated record reports at most the hits sent for its slice
    if (record.header_flags[0])
      bw_report::check(record.items.size() == TbHeaderItems + TbTrailerItems &&
                       record.block_mask == 0 && record.blocks == 0,
                       $sformatf("truncated slice %0d: %0d items, T4 %06h", id,
                                 record.items.size(), record.block_mask));
    if (record.flags[0]) begin
      bw_report::check(record.hit_total <= sent, $sformatf(
                       "truncated slice %0d: T1 %0d is above the %0d hits sent", id,
                       record.hit_total, sent));
    end
    if (!record.flags[0] && !record.flags[2]) return;

    // Find the largest page and slot bounds from the slice's earliest opening to
    // the tick after its record ended, because a record can start before its
    // slice closes
    from_cycle = opening_lower_bound(k, set);
    max_pages = 0;
    max_slots = 0;
    overload = 0;
    forcible = 0;
    for (int i = sample_cycles.size() - 1; i >= 0 && sample_cycles[i] >= from_cycle; i--) begin
      if (sample_cycles[i] > record.last_cycle + 15) continue;
      if (page_samples[i] > max_pages) max_pages = page_samples[i];
      if (slot_samples[i] > max_slots) max_slots = slot_samples[i];
      overload |= overload_samples[i];
      forcible |= forcible_samples[i];
    end
    if (verbose)
      $display("[%0d] %s: slice %0d flags %02h, pages at most %0d, slots at most %0d%s%s",
               env.clock.cycle, name, id, record.flags, max_pages, max_slots,
               overload ? ", overload possible" : "", forcible ? ", pages may reach LOW" : "");

    // A slice may be truncated by overload under TRUNCATE, by a full buffer, or,
    // whatever its own policy, by a hit dropped while waiting at or after its
    // start. The latest drop is taken as the record ends, so this last term
    // allows more than the block may do.
    if (record.flags[0]) begin
      bit allowed;
      allowed = max_pages >= 8192 - 16 || (set.policy == 1'b1 && overload) ||
          (drop_possible && env.model.slice_start(k) <= drop_time_upper);
      if (expect_no_truncation) fail($sformatf("slice %0d truncated", id));
      else if (!allowed)
        fail($sformatf(
             "slice %0d truncated, but at most %0d pages (HIGH %0d) and %0d slots were in use",
             id, max_pages, set.high, max_slots));
    end

    // A forced close needs overload with the pages at or above LOW. The bound
    // is judged again at the end, without the pages of truncated slices.
    if (record.flags[2]) begin
      if (expect_no_forced_close) fail($sformatf("slice %0d closed by a forced close", id));
      else if (!forcible)
        fail($sformatf("slice %0d forced closed with at most %0d pages, LOW %0d%s", id,
                       max_pages, set.low,
                       overload ? ", overload only from slots or waiting items" : ""));
      else begin
        forced_slices.push_back(k);
        forced_from.push_back(from_cycle);
        forced_until.push_back(record.last_cycle + 15);
      end
    end
  endfunction

  // A link's time never runs ahead of local time, so no slice opens before local
  // time reaches the end of the slice D - 1 places before it
  protected function longint unsigned opening_lower_bound(int k, tb_param_set_t set);
    tb_time_t open_tick;
    tb_time_t start;
    longint ticks_ahead;
    longint earliest;
    start = env.model.slice_start(k);
    ticks_ahead = longint'(set.window) * set.slice_ticks;
    open_tick = (start > tb_time_t'(ticks_ahead)) ? start - tb_time_t'(ticks_ahead) : 0;
    if (env.clock.now <= open_tick) return env.clock.cycle;
    earliest = longint'(env.clock.cycle) - 15 * longint'(env.clock.now - open_tick) - 2000;
    return (earliest < 0) ? 0 : longint'(earliest);
  endfunction

  protected function void note_page_event(int k, int delta);
    page_event_cycles.push_back(env.clock.cycle);
    page_event_slices.push_back(k);
    page_event_deltas.push_back(delta);
  endfunction

  // A slice truncated at its opening holds no page, and only a full buffer can
  // truncate a slice after it has placed hits. Unless the page bound without
  // truncated slices comes near a full buffer, that bound applies to every
  // forced close, which needs the pages at or above LOW while overload may be set.
  function void check_forced_closes();
    int event_index;
    int pages;
    int peak;
    int window_peak[];
    bit forcible[];
    bw_run_info run;
    run = env.model.run;
    if (run == null) return;
    forcible = new[forced_slices.size()];
    window_peak = new[forced_slices.size()];
    event_index = 0;
    pages = 16 + int'(page_slack);
    peak = pages;
    foreach (sample_cycles[i]) begin
      while (event_index < page_event_cycles.size() &&
             page_event_cycles[event_index] <= sample_cycles[i]) begin
        if (!run.truncated.exists(page_event_slices[event_index]))
          pages += page_event_deltas[event_index];
        event_index++;
      end
      if (pages > peak) peak = pages;
      foreach (forced_slices[f]) begin
        tb_param_set_t set;
        if (sample_cycles[i] < forced_from[f] || sample_cycles[i] > forced_until[f]) continue;
        set = env.model.set_of(forced_slices[f]);
        if (pages > window_peak[f]) window_peak[f] = pages;
        if (overload_samples[i] && pages >= int'(set.low)) forcible[f] = 1;
      end
    end
    untruncated_page_peak = peak;
    $display("[%0d] %s: page bound without truncated slices peaks at %0d", env.clock.cycle, name,
             peak);
    if (peak >= 8192 - 16) return;
    foreach (forced_slices[f])
    if (!forcible[f])
      fail($sformatf(
           "slice %0d forced closed, but without truncated slices at most %0d pages, LOW %0d",
           run.first_id + forced_slices[f], window_peak[f],
           env.model.set_of(forced_slices[f]).low));
  endfunction

  function int slots_used_upper();
    if (env.model.run == null) return 0;
    return env.model.run.newest + 2 - oldest_unreleased;
  endfunction

  // Bring the page bound up to date once per tick
  protected function void sample_pages();
    bw_run_info run;
    run = env.model.run;
    if (run == null) return;

    // Start the bounds again at each START, which gives every page back and
    // numbers the slices of the new run from zero
    if (run != pages_run) begin
      pages_run = run;
      link_hits.delete();
      slice_pages.delete();
      release_due.delete();
      released.delete();
      oldest_unreleased = 0;
      pages_upper = 16;
      started_slices.delete();
      started_cycles.delete();
      started_highest = -1;
      link_hit_seen = '{default: 1'b0};
    end

    // Add the pages of new hits
    while (hits_scanned < env.model.hits.size()) begin
      tb_hit_t hit;
      int k;
      longint key;
      hit = env.model.hits[hits_scanned];
      hits_scanned++;
      k = hit.slice_index;
      if (hit.generation != env.model.generation || k < 0) continue;
      if (!link_hit_seen[hit.link] || hit.tick_time > link_hit_time[hit.link])
        link_hit_time[hit.link] = hit.tick_time;
      link_hit_seen[hit.link] = 1;
      if (!env.model.in_mask(k, hit.link) || released.exists(k)) continue;
      key = 24 * longint'(k) + hit.link;
      if (!slice_pages.exists(k)) slice_pages[k] = 0;
      if (!link_hits.exists(key)) link_hits[key] = 0;
      if (link_hits[key] % 16 == 0) begin
        slice_pages[k]++;
        pages_upper++;
        note_page_event(k, 1);
      end
      link_hits[key]++;
    end

    // Release the pages of slices emitted long enough ago
    foreach (release_due[k]) begin
      if (release_due[k] > env.clock.cycle) continue;
      if (slice_pages.exists(k)) begin
        pages_upper -= slice_pages[k];
        note_page_event(k, -slice_pages[k]);
      end
      released[k] = 1;
      release_due.delete(k);
      for (int l = 0; l < 24; l++) link_hits.delete(24 * longint'(k) + l);
      slice_pages.delete(k);
    end
    while (released.exists(oldest_unreleased)) oldest_unreleased++;

    update_newest_lower(run);
    update_overload(run);

    // Count a rise as a wait rise once the estimate has caught up with it
    if (late_rise_links != 0) begin
      if (all_waited_since(late_rise_links, env.clock.cycle - late_rise_cycle + 45)) begin
        wait_hold_rises++;
        late_rise_links = '0;
      end else if (env.clock.cycle > late_rise_cycle + WaitLateCycles) begin
        late_rise_links = '0;
      end
    end
    if (pages_upper + int'(page_slack) > pages_upper_peak)
      pages_upper_peak = pages_upper + page_slack;
    if (slots_used_upper() > slots_upper_peak) slots_upper_peak = slots_used_upper();
    sample_cycles.push_back(env.clock.cycle);
    page_samples.push_back(pages_upper + page_slack);
    slot_samples.push_back(slots_used_upper());
    overload_samples.push_back(may_overload);
    forcible_samples.push_back(may_force);
  endfunction

  // The block opens slices up to the window depth past the last slice whose
  // record has ended, as far as released slots allow. The record's last beat
  // is taken 30 cycles late to cover the opening itself.
  protected function void update_newest_lower(bw_run_info run);
    int window_limit;
    int slot_limit;
    while (started_cycles.size() != 0 && started_cycles[0] + 30 <= env.clock.cycle) begin
      if (started_slices[0] > started_highest) started_highest = started_slices[0];
      void'(started_slices.pop_front());
      void'(started_cycles.pop_front());
    end
    window_limit = started_highest + int'(env.model.set_of(started_highest + 1).window);
    slot_limit = oldest_unreleased + 31;
    newest_lower = (window_limit < slot_limit) ? window_limit : slot_limit;
    if (newest_lower > run.newest) newest_lower = run.newest;
  endfunction

  // Overload may be set from the time the page bound reaches the lowest HIGH,
  // or the slot bound the reserve. It may stay set until the page bound falls
  // below the lowest LOW with slots free, no item of a link in the next
  // slice's, an open slice's or an armed commit's mask may wait beyond the
  // newest open slice, and the next slice to open starts after every hit that
  // may have been dropped while waiting.
  protected function void update_overload(bw_run_info run);
    int high;
    int low;
    int pages;
    bit slots_short;
    bit pressure;
    bit truncate_policy;
    bit drop_pending;
    bit [23:0] masks;
    bit [23:0] waiting;
    bit receiver_short;
    tb_time_t next_start;
    high = 8192;
    low = 8192;
    masks = 0;
    truncate_policy = 0;
    for (int k = first_newest(run); k <= last_newest(run); k++) begin
      tb_param_set_t set;
      set = env.model.set_of(k);
      if (int'(set.high) < high) high = set.high;
      if (int'(set.low) < low) low = set.low;
      masks |= set.link_mask;
      if (set.policy == 1'b1) truncate_policy = 1;
    end
    masks |= env.model.armed_masks();
    pages = pages_upper + int'(page_slack);
    slots_short = slots_used_upper() >= 32 - int'(slot_reserve(run.newest + 1));
    pressure = pages >= high || slots_short;
    if (pressure) may_overload = 1;

    // Find items that may wait beyond the newest open slice
    next_start = env.model.slice_start(newest_lower + 1);
    may_wait = 0;
    waiting = '0;
    for (int l = 0; l < 24; l++)
    if (masks[l] && run.link_passed_any[l] && run.link_time[l] >= next_start) begin
      may_wait = 1;
      waiting[l] = 1'b1;
      wait_seen[l] = 1'b1;
      wait_seen_cycle[l] = env.clock.cycle;
    end

    // A waiting link with a nearly full receiver sets overload under TRUNCATE
    receiver_short = receiver_full(waiting);
    if (receiver_short && truncate_policy) begin
      may_overload = 1;
      full_wait_cycles += 15;
    end

    // Under TRUNCATE such hits may be dropped while overload is set
    if (may_overload && truncate_policy) begin
      for (int l = 0; l < 24; l++) begin
        if (!masks[l] || !link_hit_seen[l] || link_hit_time[l] < next_start) continue;
        if (!drop_possible || link_hit_time[l] > drop_time_upper)
          drop_time_upper = link_hit_time[l];
        drop_possible = 1;
      end
    end
    drop_pending = drop_possible && next_start <= drop_time_upper;

    if (!pressure && pages < low && !may_wait && !drop_pending) may_overload = 0;
    if (may_overload && may_wait) wait_cycles += 15;
    if (may_overload && !pressure && pages < low) catch_up_cycles += 15;
    may_force = may_overload && pages >= low;
    if (may_overload) env.model.note_admission(env.clock.cycle);
  endfunction

  // Count the words that can take a receiver entry, and the idles among them
  function void note_word(int unsigned link, tb_word_t word);
    bit idle;
    idle = word.ctrl && word.data[31:28] == 4'h5;
    if (!word.ctrl || idle) receiver_words[link]++;
    if (idle) idle_words[link]++;
  endfunction

  // Bring the receiver bounds up to date once per tick, and tell whether a
  // waiting link may hold more than 96 entries
  protected function bit receiver_full(bit [23:0] waiting);
    bit full;
    full = 0;
    for (int l = 0; l < 24; l++) begin
      receiver_upper[l] += receiver_words[l];
      receiver_words[l] = 0;
      if (receiver_upper[l] > 128) receiver_upper[l] = 128;
      if (!waiting[l] && receiver_upper[l] != 0) receiver_upper[l]--;
      if (waiting[l] && receiver_upper[l] > WaitFullEntries) full = 1;
    end
    return full;
  endfunction

  // Wait a number of ticks, polling the status registers on the way
  task run_ticks(int unsigned ticks, int unsigned poll_ticks = 500);
    while (ticks != 0) begin
      int unsigned step;
      step = (ticks < poll_ticks) ? ticks : poll_ticks;
      env.wait_ticks(step);
      ticks -= step;
      poll_status();
    end
  endtask

  protected function void watch_hold();
    read_hold_any |= env.phy.hold;
    read_hold_all &= env.phy.hold;
    if (env.phy.hold != 0) read_hold_raised = 1;
    else read_hold_clear = 1;
  endfunction

  // Read a register while recording fe_hold on every cycle of the access, from
  // the cycle it starts to the cycle it ends
  task read_watching_hold(bit [11:0] addr, output bit [31:0] data, output bit [23:0] hold_any,
                          output bit [23:0] hold_all, output bit hold_raised,
                          output bit hold_clear);
    read_hold_any = '0;
    read_hold_all = '1;
    read_hold_raised = 0;
    read_hold_clear = 0;
    watch_hold();
    watching_read = 1;
    env.rc.read(addr, data);
    watching_read = 0;
    watch_hold();
    hold_any = read_hold_any;
    hold_all = read_hold_all;
    hold_raised = read_hold_raised;
    hold_clear = read_hold_clear;
  endtask

  // Read the status registers and compare hold with the pins. Each read must
  // show fe_hold as it was in some cycle of that access, and overload may be
  // clear while a receiver keeps its link held. Overload read on both sides of
  // HOLD_LINKS, with a closed slice surely holding pages, holds every link.
  task poll_status();
    bit [31:0] status;
    bit [31:0] status_after;
    bit [31:0] links;
    bit [31:0] newest;
    bit [31:0] entries_before;
    bit [31:0] entries_after;
    bit [23:0] hold_any[3];
    bit [23:0] hold_all[3];
    bit hold_raised[3];
    bit hold_clear[3];
    bit draining;
    if (env.model.run != null) begin
      if (env.model.run != newest_run) newest_read = -1;
      newest_run = env.model.run;
      env.rc.read(bw_adm_reg::NewestSlice, newest);
      if (int'(newest - env.model.run.first_id) > newest_read &&
          int'(newest - env.model.run.first_id) <= env.model.run.newest)
        newest_read = int'(newest - env.model.run.first_id);
    end

    // Read STATUS, HOLD_LINKS and STATUS again
    draining = drain_sure();
    if (draining) env.rc.read(bw_adm_reg::OverloadEntries, entries_before);
    read_watching_hold(bw_adm_reg::Status, status, hold_any[0], hold_all[0], hold_raised[0],
                       hold_clear[0]);
    read_watching_hold(bw_adm_reg::HoldLinks, links, hold_any[1], hold_all[1], hold_raised[1],
                       hold_clear[1]);
    read_watching_hold(bw_adm_reg::Status, status_after, hold_any[2], hold_all[2],
                       hold_raised[2], hold_clear[2]);

    // Judge HOLD_LINKS only when overload cannot have cleared between the STATUS reads.
    // Two set reads alone allow a clear and a new entry in between, and while overload
    // is clear a link with a quiet receiver may fall.
    if (status[16] && status_after[16] && draining && drain_sure()) begin
      env.rc.read(bw_adm_reg::OverloadEntries, entries_after);
      if (entries_after == entries_before) begin
        overload_reads_draining++;
        bw_report::check(links[23:0] == bw_hold_rule::required(1'b1, 1'b1, 1'b1, '0),
                         $sformatf("HOLD_LINKS %06h in overload while a closed slice holds pages",
                                   links[23:0]));
      end else begin
        $display("[%0d] %s: HOLD_LINKS %06h not judged, OVERLOAD_ENTRIES went from %0d to %0d over the reads",
                 env.clock.cycle, name, links[23:0], entries_before, entries_after);
      end
    end

    // Compare each read with the pins over its own access
    bw_report::check((links[23:0] & ~hold_any[1]) == 0 && (hold_all[1] & ~links[23:0]) == 0,
                     $sformatf("HOLD_LINKS %06h, fe_hold between %06h and %06h during the read",
                               links[23:0], hold_all[1], hold_any[1]));
    bw_report::check(hold_raised[0] || !status[17], $sformatf(
                     "STATUS %08h with fe_hold low throughout the read", status));
    bw_report::check(hold_clear[0] || status[17], $sformatf(
                     "STATUS %08h with fe_hold raised throughout the read, expected hold",
                     status));
    bw_report::check(hold_raised[2] || !status_after[17], $sformatf(
                     "STATUS %08h with fe_hold low throughout the read", status_after));
    bw_report::check(hold_clear[2] || status_after[17], $sformatf(
                     "STATUS %08h with fe_hold raised throughout the read, expected hold",
                     status_after));

    // Count reads with overload clear and hold kept over all three accesses
    if (!status[16] && !hold_clear[0] && !hold_clear[1] && !hold_clear[2])
      hold_after_overload_reads++;
  endtask

  // Check the counters and causes once the run has drained
  task check_final();
    bit [31:0] entries;
    bit [31:0] hold_count;
    bit [31:0] truncated;
    bit [31:0] forced;
    bit [31:0] irq_status;
    longint difference;

    env.rc.read(bw_adm_reg::OverloadEntries, entries);
    env.rc.read(bw_adm_reg::HoldCycles, hold_count);
    env.rc.read(bw_adm_reg::SlicesTruncated, truncated);
    env.rc.read(bw_adm_reg::ForcedCloses, forced);
    env.rc.read(bw_adm_reg::IrqStatus, irq_status);
    check_forced_closes();
    $display(
        "[%0d] %s: OVERLOAD_ENTRIES %0d, HOLD_CYCLES %0d (pins %0d, %0d rises), SLICES_TRUNCATED %0d (records %0d), FORCED_CLOSES %0d (records %0d), page bound peak %0d, slot bound peak %0d, items may wait for %0d cycles of overload, %0d of them kept by waiting items alone, %0d status reads with hold kept after overload, %0d hold rises and %0d overload reads with a closed slice holding pages, %0d cycles with a waiting receiver that may hold more than 96 entries under TRUNCATE",
        env.clock.cycle, name, entries, hold_count, hold_cycles, hold_rises, truncated,
        truncated_records, forced, forced_records, pages_upper_peak, slots_upper_peak,
        wait_cycles, catch_up_cycles, hold_after_overload_reads, hold_rises_draining,
        overload_reads_draining, full_wait_cycles);

    // Count each truncated and forced slice once
    bw_report::check(truncated == truncated_records, $sformatf(
                     "SLICES_TRUNCATED %0d, truncated records %0d", truncated, truncated_records));
    bw_report::check(forced == forced_records, $sformatf(
                     "FORCED_CLOSES %0d, forced records %0d", forced, forced_records));

    // Count hold cycles as the pins showed them
    difference = longint'(hold_count) - longint'(hold_cycles);
    bw_report::check(difference >= -4 && difference <= 4 + 2 * hold_rises, $sformatf(
                     "HOLD_CYCLES %0d, fe_hold raised for %0d cycles", hold_count, hold_cycles));

    // Hold only under HOLD, while pages or slots are short, on every link at once
    bw_report::check(hold_bad_policy == 0, $sformatf(
                     "fe_hold raised for %0d cycles with no HOLD epoch open", hold_bad_policy));
    bw_report::check(hold_short_of_all == 0, $sformatf(
                     "fe_hold rose on only some links %0d times while a closed slice held pages",
                     hold_short_of_all));
    bw_report::check(hold_without_pressure == 0, $sformatf(
                     "fe_hold raised for %0d cycles with pages below LOW and slots free",
                     hold_without_pressure));

    // Enter overload before any hold or forced close, and report it with cause 9
    if (hold_rises > wait_hold_rises || forced_records != 0)
      bw_report::check(entries != 0, $sformatf(
                       "OVERLOAD_ENTRIES 0 after %0d hold rises and %0d forced closes",
                       hold_rises - wait_hold_rises, forced_records));
    bw_report::check(irq_status[bw_adm_reg::CauseOverload] == (entries != 0), $sformatf(
                     "IRQ_STATUS %08h with OVERLOAD_ENTRIES %0d", irq_status, entries));
    if (expect_overload) bw_report::check(entries != 0, "overload was never entered");
    if (expect_hold) bw_report::check(hold_rises != 0, "fe_hold was never raised");
    if (expect_no_overload) begin
      bw_report::check(entries == 0, $sformatf("OVERLOAD_ENTRIES %0d, none expected", entries));
      bw_report::check(hold_rises == 0, $sformatf("fe_hold raised %0d times, never expected",
                                                  hold_rises));
    end
    bw_report::check(malformed_records == 0, $sformatf("%0d records not in format 3",
                                                       malformed_records));
  endtask

  // With no overload entered since reset, drop the allowances that the
  // estimate of overload gave, and judge every close reason again. The
  // estimate takes the model's newest slice for the block's, so it can find
  // the slot ring short while the window catches up from far behind.
  task judge_without_overload();
    bit [31:0] entries;
    int unsigned allowed;
    int unsigned wrong;
    bw_run_info run;
    run = env.model.run;
    env.rc.read(bw_adm_reg::OverloadEntries, entries);
    if (entries != 0) begin
      $display("[%0d] %s: OVERLOAD_ENTRIES %0d, closes keep their overload allowances",
               env.clock.cycle, name, entries);
      return;
    end
    allowed = run.admission_either.size();
    run.admission_either.delete();
    foreach (run.record_reason[k]) begin
      bw_close_e seen;
      bw_close_e expected;
      seen = run.record_reason[k];
      expected = run.close_reason[k];
      if (seen == expected || (run.reason_either.exists(k) && run.reason_either[k])) continue;
      if ((seen == CLOSE_STOP || expected == CLOSE_STOP) && run.stopped &&
          run.close_cycle[k] + env.model.depth_close_allowance_cycles > run.stop_cycle)
        continue;
      wrong++;
      if (wrong <= 5)
        fail($sformatf("slice %0d closed by %s with no overload entered, expected %s",
                       run.first_id + k, seen.name(), expected.name()));
    end
    $display("[%0d] %s: no overload entered, %0d slices judged again without its allowance, %0d closed for another reason",
             env.clock.cycle, name, allowed, wrong);
    bw_report::check(wrong == 0, $sformatf(
                     "%0d slices closed for another reason with no overload entered", wrong));
  endtask

  // Slices opened during overload, and those up to the latest hit dropped while
  // waiting, form one run of consecutive truncated slices per overload entry.
  // A slice truncated because a hit found no page would break that, so the
  // page bound of check_forced_closes must stay below a full buffer. Run this
  // after check_final.
  task check_truncated_runs();
    bit [31:0] entries;
    bit in_run;
    int runs;
    int first;
    int last;
    int latest_slice;
    tb_time_t latest_lost;
    bit any_lost;
    bw_run_info run;
    run = env.model.run;
    env.rc.read(bw_adm_reg::OverloadEntries, entries);
    runs = 0;
    in_run = 0;
    first = -1;
    last = -1;
    for (int k = 0; k <= run.newest; k++) begin
      if (!run.truncated.exists(k)) begin
        in_run = 0;
        continue;
      end
      if (!in_run) runs++;
      in_run = 1;
      if (first < 0) first = k;
      last = k;
    end

    // Find the latest hit lost in a truncated slice
    any_lost = 0;
    latest_lost = 0;
    foreach (env.model.hits[i]) begin
      tb_hit_t hit;
      hit = env.model.hits[i];
      if (hit.generation != env.model.generation || hit.slice_index < 0 || hit.found) continue;
      if (!run.truncated.exists(hit.slice_index)) continue;
      if (!any_lost || hit.tick_time > latest_lost) latest_lost = hit.tick_time;
      any_lost = 1;
    end
    latest_slice = any_lost ? env.model.slice_of(latest_lost) : -1;
    $display(
        "[%0d] %s: truncated slices %0d to %0d in %0d runs, %0d overload entries, latest hit lost in them at %0h (slice %0d)",
        env.clock.cycle, name, run.first_id + first, run.first_id + last, runs, entries,
        latest_lost, run.first_id + latest_slice);
    bw_report::checks += 2;
    if (untruncated_page_peak >= 8192 - 16)
      fail($sformatf(
           "page bound reached %0d, so a slice may have been truncated for want of a page",
           untruncated_page_peak));
    if (runs > entries)
      fail($sformatf("%0d runs of truncated slices from %0d overload entries", runs, entries));
  endtask

  // A frame dropped for a full receiver buffer is not counted in FRAMES, so every
  // good frame sent must be counted there. Idles lost to a full buffer count in
  // OVERFLOWS too, so OVERFLOWS alone does not tell a lost frame.
  task check_frames_kept();
    int unsigned lost_frames;
    int unsigned lost_hits;
    int unsigned overflows;
    int unsigned links_losing;
    for (int l = 0; l < 24; l++) begin
      tb_link_stats_t stats;
      env.rc.read_link_stats(l, stats);
      overflows += stats.overflows;
      if (stats.frames >= env.mirror[l].frames) continue;
      links_losing++;
      lost_frames += env.mirror[l].frames - stats.frames;
      lost_hits += env.mirror[l].hits - stats.hits;
      fail($sformatf("link %0d: FRAMES %0d where %0d good frames were sent, HITS %0d of %0d, OVERFLOWS %0d",
                     l, stats.frames, env.mirror[l].frames, stats.hits, env.mirror[l].hits,
                     stats.overflows));
    end
    $display("[%0d] %s: %0d frames with %0d hits lost to full receivers on %0d links, OVERFLOWS %0d in all",
             env.clock.cycle, name, lost_frames, lost_hits, links_losing, overflows);
    bw_report::check(lost_frames == 0, $sformatf("%0d frames lost to full receivers", lost_frames));
  endtask

  // Every hit of a masked-in slice is in a record, in a truncated slice, or
  // may be stale. A link whose receiver overflowed may also lose hits there.
  task check_accounted(bit allow_overflow_loss = 0, bit allow_stale = 1);
    int unsigned unaccounted;
    int unsigned in_truncated;
    int unsigned overflowed;
    int unsigned total;
    bit link_overflowed[24];
    bw_run_info run;
    run = env.model.run;
    if (allow_overflow_loss) begin
      for (int l = 0; l < 24; l++) begin
        tb_link_stats_t stats;
        env.rc.read_link_stats(l, stats);
        link_overflowed[l] = stats.overflows != 0;
      end
    end
    foreach (env.model.hits[i]) begin
      tb_hit_t hit;
      hit = env.model.hits[i];
      if (hit.generation != env.model.generation || hit.slice_index < 0) continue;
      if (!env.model.in_mask(hit.slice_index, hit.link)) continue;
      total++;
      if (hit.found) continue;
      if (run.truncated.exists(hit.slice_index)) begin
        in_truncated++;
        continue;
      end
      if (allow_stale && !env.model.must_place(hit.slice_index, hit.commit_cycle, hit.link))
        continue;
      if (link_overflowed[hit.link]) begin
        overflowed++;
        continue;
      end
      unaccounted++;
      if (unaccounted <= 5)
        bw_report::error($sformatf("link %0d hit at %0h of slice %0d neither placed nor flagged",
                                   hit.link, hit.tick_time, run.first_id + hit.slice_index));
    end
    bw_report::check(unaccounted == 0, $sformatf("%0d of %0d hits lost without a flag",
                                                 unaccounted, total));
    $display(
        "[%0d] %s: %0d hits, %0d in truncated slices, %0d on overflowed links, %0d lost without a flag",
        env.clock.cycle, name, total, in_truncated, overflowed, unaccounted);
  endtask

  // Start the block for a run under HOLD, or TRUNCATE where asked, in which
  // the receivers may lose idles unless told otherwise but no slice may be
  // truncated or forced closed. A beat rate of zero leaves the serializers as
  // they are.
  task start_hold_run(longint unsigned watchdog, int unsigned link_timeout = 0,
                      int unsigned beats_per_15 = 15, bit truncate = 0, bit overflows = 1);
    env.watchdog_cycles = watchdog;
    env.allow_overflows = overflows;
    env.scoreboard.allow_truncation = truncate;
    expect_no_truncation = !truncate;
    expect_no_forced_close = 1;
    env.start();
    start();
    if (link_timeout != 0) env.rc.set_link_timeout(link_timeout);

    // Set the uplinks' beat rate
    if (beats_per_15 != 0)
      foreach (env.serializer[u]) env.serializer[u].beats_per_15 = beats_per_15;
  endtask

  // Default set under HOLD, or TRUNCATE where asked
  function tb_param_set_t hold_set(int unsigned slice_ticks, int unsigned window,
                                   bit truncate = 0);
    tb_param_set_t set;
    set = tb_default_set();
    set.policy = truncate;
    set.slice_ticks = slice_ticks;
    set.window = window;
    return set;
  endfunction

  // Lag bound of the front ends of hold_traffic at its default latencies: 8
  // ticks of latency, 1 of jitter, a frame span of 24 and up to 67 for the
  // words queued ahead of a trailer. Their link timeout is that bound in
  // cycles with 1,024 cycles to spare.
  localparam int unsigned HoldLagTicks = 100;
  localparam int unsigned HoldLinkTimeout = 15 * HoldLagTicks + 1024;

  // Bursty hits on every link, each front end a few ticks behind with one
  // tick of jitter
  function void hold_traffic(real mean_active = 30.0, real mean_silent = 20.0,
                             int unsigned spacing = 1, int unsigned latency_min = 3,
                             int unsigned latency_max = 8);
    env.set_traffic(24'hFF_FFFF, mean_active, 1.0, mean_silent, 1.0, spacing);
    foreach (env.fe[l]) begin
      env.fe[l].latency = tb_range(latency_min, latency_max);
      env.fe[l].jitter = 1;
    end
  endfunction

  // Have every front end obey hold at the last tick of its reaction and keep
  // the hits its pixels make while held, to send them once hold falls
  function void keep_held_hits(int unsigned reaction_ticks);
    foreach (env.fe[l]) begin
      env.fe[l].hold_reaction = reaction_ticks;
      env.fe[l].hold_worst_case = 1;
      env.fe[l].keep_held_hits = 1;
    end
  endfunction

  // Quiesce the links, stop the run and wait for the drain
  task drain_hold_run(int unsigned drain_polls = 8000);
    poll_status();
    env.quiesce_links();
    env.rc.run_stop();
    env.rc.wait_drained(drain_polls);
  endtask

  // Silence the front ends of the given links, run until DEAD_LINKS names
  // every one of them, and read the newest slice then
  task silence_until_dead(bit [23:0] links, int unsigned poll_ticks, output bit [31:0] newest);
    bit [31:0] dead;
    int unsigned polls;
    foreach (env.fe[l]) if (links[l]) env.fe[l].silence(env.clock.now);
    if (links == 24'hFF_FFFF)
      $display("[%0d] %s: every front end silent from tick %0h", env.clock.cycle, name,
               env.clock.now);
    else
      $display("[%0d] %s: links %06h silent from tick %0h", env.clock.cycle, name, links,
               env.clock.now);

    // Poll DEAD_LINKS
    polls = 0;
    do begin
      run_ticks(poll_ticks, poll_ticks);
      env.rc.read(RegDeadLinks, dead);
      polls++;
    end while (dead[23:0] != links && polls < 40);
    env.check_dead_links(links);
    env.rc.read(RegNewestSlice, newest);
  endtask

  // Read the newest slice and require that the slice after it starts after a
  // tick. A tick of zero stands for the current tick once the read has ended.
  task check_caught_up(output bit [31:0] newest, input tb_time_t tick = 0);
    tb_time_t limit;
    env.rc.read(RegNewestSlice, newest);
    limit = (tick != 0) ? tick : env.clock.now;
    bw_report::check(env.model.slice_start(int'(newest - env.model.run.first_id) + 1) > limit,
                     $sformatf("newest slice %0d has not caught up with the links", newest));
  endtask

  // Check the drained run: close reasons again where no overload was entered,
  // every slice and counter, admission, frames kept by the receivers, every
  // hit placed, flagged or allowed to be stale, and outside TRUNCATE every hit
  // placed unless its slice closed by force or depth. The frame and placement
  // checks can be left out.
  task check_hold_run(bit judge = 1, bit truncate = 0, bit frames_kept = 1, bit no_loss = 1);
    if (judge) judge_without_overload();
    env.check_run_complete();
    env.check_counters();
    check_final();
    if (truncate) check_truncated_runs();
    if (frames_kept) check_frames_kept();
    check_accounted(0, 1);
    if (!truncate && no_loss) env.check_no_loss(1);
  endtask
endclass

// Close a force-closed slice in the model before the scoreboard sees its record
class bw_adm_hook extends bw_env_hook;
  bw_adm_monitor monitor;

  function new(bw_adm_monitor monitor);
    this.monitor = monitor;
  endfunction

  virtual function void word(bw_env env, int unsigned link, tb_word_t word);
    monitor.note_word(link, word);
  endfunction

  virtual function bit take_record(bw_env env, bw_record record);
    int count;
    count = record.items.size();
    if (count >= TbHeaderItems + TbTrailerItems && record.items[0][27:24] == 4'h0 &&
        record.items[count-TbTrailerItems][2])
      monitor.note_forced_close(record.items[0], record.items[1]);
    return 0;
  endfunction
endclass
