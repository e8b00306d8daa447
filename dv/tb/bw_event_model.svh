// Reference model of triggers and event records

typedef enum int {
  TRIG_PENDING,
  TRIG_ACCEPTED,
  TRIG_LATE,
  TRIG_OVERFLOWED,
  TRIG_IGNORED
} tb_trigger_outcome_e;

// One trigger and what the specification makes of it
class bw_trigger;
  int index;
  tb_time_t trigger_time;
  longint unsigned cycle;
  tb_time_t horizon;
  tb_trigger_outcome_e outcome;
  longint unsigned judged;
  bit admission_known;
  bit took_slot;
  bit by_stream;
  bit overflow_or_ignored;
  longint unsigned drop_latest;
  bit [31:0] event_id;
  bw_record record;

  // Window after clipping
  int slice;
  int first_slice;
  int last_slice;
  tb_time_t window_start;
  tb_time_t window_end;
  bit clipped;
endclass

// What admission control may have done to a slice, as far as a test can bound it.
// This default allows no truncation and no forced close.
class bw_event_admission;
  virtual function bit may_truncate(int k, longint unsigned until_cycle);
    return 0;
  endfunction

  virtual function bit may_force(int k, longint unsigned until_cycle);
    return 0;
  endfunction

  // A hit of the slice may have found no free page, so hits placed before may remain
  virtual function bit may_lack_page(int k, longint unsigned until_cycle);
    return 0;
  endfunction

  // The slice surely opened truncated, so none of its hits can have been placed
  virtual function bit truncated_whole(int k);
    return 0;
  endfunction

  // A hit may have been classified while the window lagged behind it, over
  // slices whose masks all leave its link out, which makes it MASKED
  virtual function bit may_mask(int k, int unsigned link, longint unsigned commit_cycle);
    return 0;
  endfunction
endclass

// A bit error that a test wrote into the chain of one slice and link
typedef enum int {
  ECC_DATA_CORRECTED,
  ECC_DATA_UNCORRECTABLE,
  ECC_PAGE_CORRECTED,
  ECC_PAGE_UNCORRECTABLE,
  ECC_CHAIN_CORRECTED,
  ECC_CHAIN_UNCORRECTABLE
} tb_ecc_fault_e;

class bw_ecc_fault;
  int slice;
  int unsigned link;
  tb_ecc_fault_e kind;

  // Index of the page in the chain, for errors in hit words or a page descriptor
  int page;

  // Event records whose reads met the error
  int unsigned reads;
endclass

class bw_event_model;
  bw_ref_model model;
  bw_clock_state clock;

  int unsigned trigger_latency = 2000;
  int unsigned horizon_margin = 3;
  int unsigned pending_limit = 64;
  bw_event_admission admission;
  bit verbose;

  // Triggers of the current run, in the order they were sent
  bw_trigger triggers[$];
  bw_trigger by_id[int];
  protected int resolve_cursor;
  protected int admit_cursor;
  protected int live_floor;
  protected bit records_changed;
  protected bit [31:0] next_id;
  protected tb_time_t horizon;
  protected longint unsigned start_cycle;
  protected bit running;

  // Counter predictions since the last core reset
  int unsigned accepted;
  int unsigned late;
  int unsigned overflowed;
  int unsigned ignored;
  int unsigned overflowed_or_ignored;

  // How the overflow check was decided
  int unsigned admitted_by_bounds;
  int unsigned overflowed_by_bounds;
  int unsigned decided_by_stream;
  int unsigned twin_drops;

  // Event records waiting for their trigger, by event ID
  bw_record received[int];

  // Hits seen in events: 1 present, 2 absent, and how many events hold each
  byte hit_state[int];
  int unsigned hit_events[int];

  // What the events showed of each triggered slice: truncation (1 not
  // truncated, 2 truncated), the close reasons still possible as a mask of
  // bw_close_e values, and the dead links at its close
  byte slice_truncation[int];
  bit [3:0] reasons_left[int];
  bit [23:0] dead_known[int];
  bit [23:0] dead_value[int];

  // Events whose flags or missing hits only an overload explains
  bit [31:0] overload_reliant[$];
  int unsigned events_with_dead;
  int unsigned events_dead_required;
  int unsigned events_flags_required;

  // Evidence of the event under check, by slice
  protected bit event_has_hit[int];
  protected bit event_missing[int];

  // A slice cut for want of a page keeps a prefix of each link's hits. By slice
  // and link, the last position in arrival order seen in an event and the first
  // seen missing.
  protected int cut_present[longint];
  protected int cut_absent[longint];
  bit cut_seen[int];

  // Bit errors in the RAMs of this run
  bw_ecc_fault ecc_faults[$];

  // Per-uplink order and throughput
  bit [31:0] last_id[4];
  bit have_last_id[4];
  int unsigned events;
  int unsigned event_hit_items;
  longint unsigned event_beats;
  longint unsigned first_event_cycle;
  longint unsigned last_event_cycle;
  int unsigned debug_events;

  function new(bw_ref_model model, bw_clock_state clock);
    this.model = model;
    this.clock = clock;
    admission = new();
  endfunction

  protected function void forget_slices();
    slice_truncation.delete();
    reasons_left.delete();
    dead_known.delete();
    dead_value.delete();
    cut_present.delete();
    cut_absent.delete();
    cut_seen.delete();
    overload_reliant.delete();
  endfunction

  function void core_reset();
    ecc_faults.delete();
    triggers.delete();
    by_id.delete();
    hit_state.delete();
    hit_events.delete();
    received.delete();
    forget_slices();
    resolve_cursor = 0;
    admit_cursor = 0;
    live_floor = 0;
    next_id = 0;
    horizon = 0;
    running = 0;
    accepted = 0;
    late = 0;
    overflowed = 0;
    ignored = 0;
    overflowed_or_ignored = 0;
    admitted_by_bounds = 0;
    overflowed_by_bounds = 0;
    decided_by_stream = 0;
    twin_drops = 0;
    trigger_latency = 2000;
    foreach (have_last_id[u]) have_last_id[u] = 0;
  endfunction

  // A START was accepted: event IDs and the horizon restart
  function void run_started(longint unsigned cycle);
    resolve_all();
    ecc_faults.delete();
    triggers.delete();
    by_id.delete();
    hit_state.delete();
    hit_events.delete();
    received.delete();
    forget_slices();
    resolve_cursor = 0;
    admit_cursor = 0;
    live_floor = 0;
    next_id = 0;
    horizon = 0;
    start_cycle = cycle;
    running = 1;
    foreach (have_last_id[u]) have_last_id[u] = 0;
  endfunction

  // Judge a trigger as the block does four cycles after it is presented
  function void trigger_sent(tb_trigger_msg_t message);
    bw_trigger trigger;
    tb_time_t now_horizon;
    trigger = new();
    trigger.index = triggers.size();
    trigger.trigger_time = message.trigger_time;
    trigger.cycle = message.cycle;
    trigger.judged = message.cycle + 4;
    now_horizon = message.local_time > trigger_latency ? message.local_time - trigger_latency : 0;
    if (now_horizon > horizon) horizon = now_horizon;
    trigger.horizon = horizon;
    trigger.outcome = TRIG_PENDING;

    // Settle the first two rows now, and leave the pending count to advance()
    if (!running || model.run == null || model.run.stopped) trigger.outcome = TRIG_IGNORED;
    else if (trigger.trigger_time + horizon_margin < horizon) trigger.outcome = TRIG_LATE;
    else if (trigger.trigger_time < horizon + horizon_margin)
      bw_report::error($sformatf(
                       "event model: trigger at %0h lies within %0d ticks of the horizon %0h",
                       trigger.trigger_time,
                       horizon_margin,
                       horizon
                       ));
    case (trigger.outcome)
      TRIG_IGNORED: ignored++;
      TRIG_LATE: late++;
      default: ;
    endcase
    if (trigger.outcome != TRIG_PENDING) trigger.admission_known = 1;
    if (verbose)
      $display("[%0d] trigger %0d at %0h, horizon %0h: %s", message.cycle, trigger.index,
               trigger.trigger_time, horizon, trigger.outcome.name());
    triggers.push_back(trigger);
  endfunction

  // Bound the triggers pending in the judgement cycle of a trigger.
  // The interface leaves the cycle of the handoff to dispatch to the block (a
  // trigger stays pending "until its event is handed to dispatch or it is
  // ignored"), so an accepted trigger counts as certain until its last slice
  // closes and as possible until its first beat. An ignored one stays possible
  // until a later event starts, since triggers are resolved in arrival order.
  protected function void pending_bounds(bw_trigger trigger, output int low, output int high);
    longint unsigned judged;
    bw_run_info run;
    run = model.run;
    judged = trigger.judged;
    low = 0;
    high = 0;
    for (int i = live_floor; i < trigger.index; i++) begin
      bw_trigger older;
      older = triggers[i];
      case (older.outcome)
        TRIG_ACCEPTED: begin
          compute_window(older);
          if (!run.close_cycle.exists(older.last_slice) || run.close_cycle[older.last_slice] > judged)
            low++;
          if (older.record == null || older.record.first_cycle > judged) high++;
        end
        TRIG_PENDING: begin
          high++;
          if (older.trigger_time >= run.start_time && !run.stopped &&
              model.slice_of(older.trigger_time) > run.newest)
            low++;
        end
        TRIG_IGNORED: if (older.took_slot && !resolved_by(older, judged)) high++;
        default: ;
      endcase
    end
  endfunction

  // A later trigger's event started by the given cycle, so this one was resolved
  protected function bit resolved_by(bw_trigger trigger, longint unsigned cycle);
    for (int i = trigger.index + 1; i < triggers.size(); i++)
    if (triggers[i].outcome == TRIG_ACCEPTED && triggers[i].record != null &&
        triggers[i].record.first_cycle <= cycle)
      return 1;
    return 0;
  endfunction

  // Drop triggers from the bound sums once they can hold no slot in later judgements
  protected function void advance_live_floor(longint unsigned cycle);
    while (live_floor < resolve_cursor) begin
      bw_trigger older;
      older = triggers[live_floor];
      if (older.outcome == TRIG_ACCEPTED &&
          (older.record == null || older.record.first_cycle > cycle))
        break;
      if (older.outcome == TRIG_IGNORED && older.took_slot && !resolved_by(older, cycle))
        break;
      live_floor++;
    end
  endfunction

  // Find the slices and the clipped window of a trigger in a triggered slice
  function void compute_window(bw_trigger trigger);
    tb_param_set_t set;
    longint low;
    tb_time_t high;
    int first;
    int last;
    bw_run_info run;
    run = model.run;
    trigger.slice = model.slice_of(trigger.trigger_time);
    set = model.set_of(trigger.slice);
    low = longint'(trigger.trigger_time) - longint'(set.trigger_before);
    high = trigger.trigger_time + set.trigger_after;
    trigger.clipped = 0;

    // Walk back to the slice holding the window start
    first = trigger.slice;
    while (low < longint'(model.slice_start(first))) begin
      if (first == 0 || model.set_of(first - 1).mode == 1'b0) begin
        low = longint'(model.slice_start(first));
        trigger.clipped = 1;
        break;
      end
      first--;
    end

    // Walk forward to the slice holding the window end
    last = trigger.slice;
    while (high >= model.slice_start(last + 1)) begin
      if (model.set_of(last + 1).mode == 1'b0 || (run.stopped && last + 1 > run.newest)) begin
        high = model.slice_start(last + 1) - 1;
        trigger.clipped = 1;
        break;
      end
      last++;
    end
    trigger.first_slice = first;
    trigger.last_slice = last;
    trigger.window_start = tb_time_t'(low);
    trigger.window_end = high;
  endfunction

  // Decide the pending count of the oldest trigger not yet judged by it
  protected function bit admit_next(bit final_pass);
    bw_trigger trigger;
    int low;
    int high;
    while (admit_cursor < triggers.size() && triggers[admit_cursor].admission_known) admit_cursor++;
    if (admit_cursor >= triggers.size()) return 0;
    trigger = triggers[admit_cursor];
    if (trigger.by_stream && !records_changed && !final_pass) return 0;
    if (!final_pass && clock.cycle <= trigger.judged) return 0;
    advance_live_floor(trigger.judged);
    pending_bounds(trigger, low, high);
    if (high < int'(pending_limit)) begin
      trigger.admission_known = 1;
      trigger.took_slot = 1;
      trigger.by_stream = 0;
      admitted_by_bounds++;
    end else if (low >= int'(pending_limit)) begin
      trigger.admission_known = 1;
      trigger.by_stream = 0;
      trigger.outcome = TRIG_OVERFLOWED;
      overflowed++;
      overflowed_by_bounds++;
    end else trigger.by_stream = 1;
    if (verbose)
      $display("[%0d] trigger %0d judged at %0d: %0d to %0d pending%s", clock.cycle, trigger.index,
               trigger.judged, low, high, trigger.by_stream ? ", left to the events" : "");
    return trigger.admission_known;
  endfunction

  // Tell whether an event record carries the window of a trigger
  protected function bit window_matches(bw_trigger trigger, bw_record record);
    if (record.items.size() < 8) return 0;
    compute_window(trigger);
    return {record.items[3][15:0], record.items[2]} == trigger.window_start &&
        record.items[4][20:8] == 13'(trigger.window_end - trigger.window_start + 1) &&
        record.items[0][15:0] == 16'(model.epoch_of(trigger.slice));
  endfunction

  // Triggers at the same time carry the same window, so an event that matches
  // one of them matches them all. When fewer such events came than triggers,
  // drop this one if the later ones can still take every event, and keep the
  // drop open over their judgements, because the stream cannot tell which
  // trigger found the queue full.
  protected function bit share_window(bw_trigger trigger, bit final_pass);
    bw_trigger twins[$];
    int matching;
    int later_possible;
    for (int i = trigger.index + 1;
         i < triggers.size() && triggers[i].trigger_time == trigger.trigger_time;
         i++)
    if (triggers[i].outcome == TRIG_PENDING) twins.push_back(triggers[i]);
    if (twins.size() == 0) begin
      trigger.outcome = TRIG_ACCEPTED;
      return 1;
    end

    // Count the events of this window from the next ID on
    matching = 0;
    while (matching <= twins.size()) begin
      if (!received.exists(next_id + matching)) begin
        if (!final_pass) return 0;
        break;
      end
      if (!window_matches(trigger, received[next_id+matching])) break;
      matching++;
    end
    if (matching > twins.size()) begin
      trigger.outcome = TRIG_ACCEPTED;
      return 1;
    end

    // Count the later twins that can still be admitted without this one
    later_possible = 0;
    foreach (twins[t]) begin
      int low;
      int high;
      if (twins[t].admission_known) begin
        if (twins[t].took_slot) later_possible++;
        continue;
      end
      if (!final_pass && clock.cycle <= twins[t].judged) return 0;
      pending_bounds(twins[t], low, high);
      if (low < int'(pending_limit)) later_possible++;
    end
    if (later_possible >= matching) begin
      trigger.outcome = TRIG_OVERFLOWED;
      trigger.drop_latest = twins[$].judged;
      twin_drops++;
    end else trigger.outcome = TRIG_ACCEPTED;
    return 1;
  endfunction

  // Take the outcome of a trigger the bounds left open from the event with the next ID
  protected function bit decide_from_stream(bw_trigger trigger, bit final_pass);
    bw_record record;
    if (!received.exists(next_id)) begin
      if (!final_pass) return 0;
      trigger.outcome = TRIG_OVERFLOWED;
    end else begin
      record = received[next_id];
      if (window_matches(trigger, record)) begin
        if (!share_window(trigger, final_pass)) return 0;
      end else begin
        bit later;
        later = 0;
        for (int i = trigger.index + 1; i < triggers.size() && !later; i++)
        if (triggers[i].outcome == TRIG_PENDING &&
            triggers[i].trigger_time >= model.run.start_time &&
            model.slice_of(triggers[i].trigger_time) <= model.run.newest &&
            model.set_of(model.slice_of(triggers[i].trigger_time)).mode == 1'b1 &&
            window_matches(triggers[i], record))
          later = 1;
        if (later) trigger.outcome = TRIG_OVERFLOWED;
        else begin
          bw_report::error($sformatf(
                           "event %0d matches neither the trigger at %0h nor a later one",
                           next_id,
                           trigger.trigger_time
                           ));
          trigger.outcome = TRIG_ACCEPTED;
        end
      end
    end
    trigger.admission_known = 1;
    decided_by_stream++;
    if (trigger.outcome == TRIG_OVERFLOWED) begin
      overflowed++;
      return 1;
    end
    trigger.took_slot = 1;
    return 1;
  endfunction

  // Resolve pending triggers in arrival order and number the accepted ones
  protected function bit resolve_next(bit final_pass);
    bw_run_info run;
    bw_trigger trigger;
    int k;
    run = model.run;
    if (resolve_cursor >= triggers.size()) return 0;
    trigger = triggers[resolve_cursor];
    if (trigger.outcome != TRIG_PENDING) begin
      resolve_cursor++;
      return 1;
    end
    if (!trigger.admission_known && !trigger.by_stream) return 0;

    // Ignore a trigger outside the triggered slices
    if (run == null || trigger.trigger_time < run.start_time) begin
      ignore(trigger);
      return 1;
    end
    k = model.slice_of(trigger.trigger_time);
    if (k > run.newest && !run.stopped) return 0;
    if (k > run.newest || model.set_of(k).mode == 1'b0) begin
      ignore(trigger);
      return 1;
    end

    // Accept it, or learn from the events that it was dropped
    if (!trigger.admission_known) begin
      if (!decide_from_stream(trigger, final_pass)) return 0;
      if (trigger.outcome == TRIG_OVERFLOWED) begin
        resolve_cursor++;
        return 1;
      end
    end
    trigger.outcome  = TRIG_ACCEPTED;
    trigger.event_id = next_id;
    by_id[next_id]   = trigger;
    next_id++;
    accepted++;
    resolve_cursor++;
    if (received.exists(trigger.event_id)) begin
      check_event(trigger, received[trigger.event_id]);
      received.delete(trigger.event_id);
    end
    return 1;
  endfunction

  // A trigger the bounds left open and that would be ignored counts as either
  protected function void ignore(bw_trigger trigger);
    trigger.outcome = TRIG_IGNORED;
    if (trigger.admission_known) ignored++;
    else begin
      trigger.admission_known = 1;
      trigger.overflow_or_ignored = 1;
      trigger.took_slot = 1;
      overflowed_or_ignored++;
      decided_by_stream++;
    end
    resolve_cursor++;
  endfunction

  // Judge and resolve as far as what has been seen allows
  protected function void advance(bit final_pass);
    bit progress;
    if (model.run == null) return;
    do begin
      progress = admit_next(final_pass);
      while (resolve_next(final_pass)) progress = 1;
    end while (progress);
    records_changed = 0;
  endfunction

  // Advance once per cycle, as judgement cycles pass
  function void tick();
    if (admit_cursor < triggers.size() && clock.cycle > triggers[admit_cursor].judged) advance(0);
  endfunction

  function void resolve_pending();
    advance(0);
  endfunction

  // Resolve what a drained or stopped run left, with every event received
  function void resolve_all();
    advance(1);
  endfunction

  function int unsigned accepted_in_run();
    return next_id;
  endfunction

  // A slice record must never come from a triggered epoch
  function void check_slice_record(bw_record record);
    int k;
    if (model.run == null || record.items.size() < 2) return;
    k = int'(record.items[1] - model.run.first_id);
    if (k < 0 || k > model.run.newest) return;
    bw_report::check(model.set_of(k).mode == 1'b0, $sformatf(
                     "slice %0d of a triggered epoch was sent as a slice record", record.items[1]));
  endfunction

  protected function void fail(bw_record record, string message);
    bw_report::error($sformatf(
                     "uplink %0d event ending at cycle %0d: %s",
                     record.uplink,
                     record.last_cycle,
                     message
                     ));
  endfunction

  // Take one event record and check it once its trigger is known
  function void add(bw_record record);
    int count;
    bit [31:0] id;
    count = record.items.size();
    events++;
    event_beats += count / 2;
    if (first_event_cycle == 0) first_event_cycle = record.first_cycle;
    last_event_cycle = record.last_cycle;
    bw_report::checks++;
    if (count < TbHeaderItems + TbTrailerItems || count % 2 != 0) begin
      fail(record, $sformatf("event of %0d items is too short or not whole beats", count));
      return;
    end

    // Check the CRC with a bitwise CRC-32 over H0 to T6
    bw_report::check(tb_crc32_items(record.items, count - 1) == record.items[count-1], $sformatf(
                     "uplink %0d: event CRC-32 %08h, expected %08h",
                     record.uplink,
                     record.items[count-1],
                     tb_crc32_items(
                         record.items, count - 1
                     )
                     ));

    // Check the order on the uplink
    id = record.items[1];
    if (have_last_id[record.uplink])
      bw_report::check(
          tb_id_after(id, last_id[record.uplink]), $sformatf(
          "uplink %0d: event %0d after event %0d", record.uplink, id, last_id[record.uplink]));
    last_id[record.uplink] = id;
    have_last_id[record.uplink] = 1;
    if (model.run == null) begin
      fail(record, $sformatf("event %0d sent with no run", id));
      return;
    end

    // Hold the record until its trigger is numbered
    if (received.exists(id) || by_id.exists(id) && by_id[id].record != null) begin
      fail(record, $sformatf("event %0d sent twice", id));
      return;
    end
    if (by_id.exists(id)) begin
      check_event(by_id[id], record);
      return;
    end
    received[id] = record;
    records_changed = 1;
    advance(0);
  endfunction

  // Note a bit error written into the chain of slice k and a link
  function bw_ecc_fault add_ecc_fault(int k, int unsigned link, tb_ecc_fault_e kind, int page = 0);
    bw_ecc_fault fault;
    fault = new();
    fault.slice = k;
    fault.link = link;
    fault.kind = kind;
    fault.page = page;
    ecc_faults.push_back(fault);
    return fault;
  endfunction

  protected function bw_ecc_fault find_fault(int k, int unsigned link, tb_ecc_fault_e kind);
    foreach (ecc_faults[i])
    if (ecc_faults[i].slice == k && ecc_faults[i].link == link && ecc_faults[i].kind == kind)
      return ecc_faults[i];
    return null;
  endfunction

  // First page of a chain that the walk cannot follow past, or a large number
  protected function int unreadable_from(int k, int unsigned link);
    bw_ecc_fault fault;
    fault = find_fault(k, link, ECC_PAGE_UNCORRECTABLE);
    return fault == null ? 1 << 30 : fault.page;
  endfunction

  // Time of the first hit of a page of one link's chain in slice k
  protected function bit page_first_tick(int k, int unsigned link, int page, output tb_time_t tick);
    int position;
    position = 0;
    if (!model.slice_hits.exists(k)) return 0;
    for (int j = 0; j < model.slice_hits[k].size(); j++) begin
      tb_hit_t hit;
      hit = model.hits[model.slice_hits[k][j]];
      if (hit.link != link) continue;
      if (position == 16 * page) begin
        tick = hit.tick_time;
        return 1;
      end
      position++;
    end
    return 0;
  endfunction

  // Tell whether an event reads the word an error lies in. The event reads the chain
  // descriptor of every covered chain. Its walk reads pages from the head and stops after
  // the first page whose first hit lies past the window, or at a page descriptor that is
  // uncorrectable, and reads nothing of a chain whose chain descriptor is uncorrectable.
  function bit event_reads(bw_trigger trigger, bw_ecc_fault fault);
    tb_time_t tick;
    if (fault.slice < trigger.first_slice || fault.slice > trigger.last_slice) return 0;
    if (fault.kind inside {ECC_CHAIN_CORRECTED, ECC_CHAIN_UNCORRECTABLE}) return 1;
    if (find_fault(fault.slice, fault.link, ECC_CHAIN_UNCORRECTABLE) != null) return 0;
    if (fault.page > unreadable_from(fault.slice, fault.link)) return 0;
    if (fault.page == 0) return 1;
    if (!page_first_tick(fault.slice, fault.link, fault.page - 1, tick)) return 0;
    return tick <= trigger.window_end;
  endfunction

  // Predict T2, T3 and control item bits 25 and 26 of an event from the errors it reads
  protected function void predict_ecc(bw_trigger trigger, output bit [23:0] uncorrectable,
                                      output bit [23:0] corrected, output bit [23:0] page_bad,
                                      output bit [23:0] chain_bad);
    uncorrectable = 0;
    corrected = 0;
    page_bad = 0;
    chain_bad = 0;
    foreach (ecc_faults[i]) begin
      bw_ecc_fault fault;
      fault = ecc_faults[i];
      if (!event_reads(trigger, fault)) continue;
      fault.reads++;
      case (fault.kind)
        ECC_DATA_CORRECTED, ECC_PAGE_CORRECTED, ECC_CHAIN_CORRECTED: corrected[fault.link] = 1;
        ECC_CHAIN_UNCORRECTABLE: begin
          uncorrectable[fault.link] = 1;
          chain_bad[fault.link] = 1;
        end
        default: begin
          uncorrectable[fault.link] = 1;
          page_bad[fault.link] = 1;
        end
      endcase
    end
  endfunction

  // Check one event record against its trigger
  protected function void check_event(bw_trigger trigger, bw_record record);
    int count;
    bit [31:0] id;
    tb_param_set_t set;
    bit [15:0] epoch;
    bit [7:0] flags;
    tb_time_t start;
    bit [23:0] block_mask;
    bit [23:0] blocks_must;
    bit [23:0] blocks_may;
    int position;
    int trailer;
    int blocks;
    int total_hits;
    int last_link;
    bw_run_info run;
    bit [23:0] uncorrectable;
    bit [23:0] corrected;
    bit [23:0] page_bad;
    bit [23:0] chain_bad;

    run = model.run;
    count = record.items.size();
    trailer = count - TbTrailerItems;
    id = record.items[1];
    trigger.record = record;
    compute_window(trigger);
    set = model.set_of(trigger.slice);
    if (debug_events != 0) begin
      debug_events--;
      $display("[%0d] event %0d on uplink %0d for trigger at %0h, slices %0d to %0d, %0d items",
               record.last_cycle, id, record.uplink, trigger.trigger_time,
               run.first_id + trigger.first_slice, run.first_id + trigger.last_slice, count);
    end

    // Check the header against the slice that holds T
    epoch = 16'(model.epoch_of(trigger.slice));
    flags = record.items[trailer][7:0];
    start = {record.items[3][15:0], record.items[2]};
    bw_report::check(record.items[0] == {4'hF, 4'h1, TbRecordFormat, epoch}, $sformatf(
                     "event %0d: H0 %08h, expected epoch %0d", id, record.items[0], epoch));
    bw_report::check(start == trigger.window_start && record.items[3][31:26] == 0 &&
                     record.items[3][25:16] == 10'(set.trigger_before), $sformatf(
                     "event %0d: window start %0h before %0d, expected %0h and %0d",
                     id,
                     start,
                     record.items[3][25:16],
                     trigger.window_start,
                     set.trigger_before
                     ));
    bw_report::check(
        record.items[4][31:8] == {
          1'b1, 3'(set.uplinks), 7'h0, 13'(trigger.window_end - trigger.window_start + 1)
        } && record.items[4][7:6] == 0 && record.items[4][5:0] == flags[5:0],
        $sformatf(
        "event %0d: H4 %08h, expected %0d uplinks, length %0d and flags %02h",
        id,
        record.items[4],
        set.uplinks,
        trigger.window_end - trigger.window_start + 1,
        flags & 8'h3F
        ));
    bw_report::check(record.items[5] == {8'h0, set.link_mask}, $sformatf(
                     "event %0d: H5 %08h, expected mask %06h", id, record.items[5], set.link_mask));
    bw_report::check(record.uplink < set.uplinks, $sformatf(
                     "event %0d on uplink %0d of %0d", id, record.uplink, set.uplinks));
    for (int k = trigger.first_slice; k <= trigger.last_slice; k++)
    if (!run.close_cycle.exists(k)) begin
      fail(record, $sformatf("event %0d: slice %0d has not closed", id, run.first_id + k));
      return;
    end

    // Predict the memory errors this event reads
    predict_ecc(trigger, uncorrectable, corrected, page_bad, chain_bad);

    // Walk the link blocks: hits, then the control item, then a pad
    event_has_hit.delete();
    event_missing.delete();
    position = TbHeaderItems;
    blocks = 0;
    total_hits = 0;
    block_mask = 0;
    last_link = -1;
    while (position < trailer) begin
      int first;
      int link;
      bit [31:0] control;
      first = position;
      while (position < trailer && record.items[position][31] == 1'b0) position++;
      if (position >= trailer) begin
        fail(record, $sformatf("event %0d: hit items run into the trailer", id));
        return;
      end
      control = record.items[position];
      if (control[31:28] != 4'hC) begin
        fail(record, $sformatf("event %0d: item %0d (%08h) is not a control item", id, position,
                               control));
        return;
      end
      link = control[20:16];
      bw_report::check(control[27] == 0 && control[23:21] == 0 && link < 24 &&
                       control[15:0] == position - first, $sformatf(
                       "event %0d: control item %08h after %0d hit items", id, control,
                       position - first
                       ));
      if (link < 24)
        bw_report::check(control[26:25] == {chain_bad[link], page_bad[link]}, $sformatf(
                         "event %0d: link %0d control item %08h, expected bits [26:25] %0b%0b",
                         id,
                         link,
                         control,
                         chain_bad[link],
                         page_bad[link]
                         ));
      if (link < 24)
        bw_report::check(control[24] == record.items[7][link], $sformatf(
                         "event %0d: link %0d block dead bit %0d, H7 %06h",
                         id,
                         link,
                         control[24],
                         record.items[7][23:0]
                         ));
      if (link <= last_link)
        fail(record, $sformatf("event %0d: link %0d block out of order", id, link));
      last_link = link;
      if (link < 24) block_mask[link] = 1;
      blocks++;
      total_hits += position - first;
      if (link < 24) check_block(record, trigger, link, first, position - first);
      position++;
      if (position % 2 != 0) begin
        bw_report::check(record.items[position] == 32'hD000_0000, $sformatf(
                         "event %0d: pad item %08h after link %0d", id, record.items[position], link
                         ));
        position++;
      end
    end
    bw_report::check(position == trailer, $sformatf("event %0d: trailer misplaced", id));

    // Check truncation, close reasons and dead links against the covered slices
    check_slice_flags(trigger, {2'b00, flags[5:0]}, record);
    check_dead_links(trigger, record);

    // Links that must, and that may, have a block. A truncated slice may have
    // no chains, so only slices known to be whole require blocks.
    blocks_must = 0;
    blocks_may  = 0;
    for (int k = trigger.first_slice; k <= trigger.last_slice; k++) begin
      if (!model.slice_hits.exists(k)) continue;
      for (int j = 0; j < model.slice_hits[k].size(); j++) begin
        tb_hit_t hit;
        hit = model.hits[model.slice_hits[k][j]];
        if (!model.in_mask(k, hit.link) || hit.commit_cycle >= record.first_cycle) continue;
        blocks_may[hit.link] = 1;
        if (model.must_place(k, hit.commit_cycle) && truncation_of(k) == 1)
          blocks_must[hit.link] = 1;
      end
    end
    bw_report::check((block_mask & blocks_must) == blocks_must &&
                     (block_mask & ~blocks_may) == 0 && record.items[6] == {8'h0, block_mask},
                     $sformatf(
                     "event %0d: H6 %08h, blocks %06h, required %06h, allowed %06h",
                     id,
                     record.items[6],
                     block_mask,
                     blocks_must,
                     blocks_may
                     ));

    // Check the trailer
    bw_report::check(record.items[trailer] == {4'hE, 20'h0, flags} &&
                     flags[7:6] == {uncorrectable != 0, corrected != 0}, $sformatf(
                     "event %0d: T0 %08h, expected ECC flags %0b%0b",
                     id,
                     record.items[trailer],
                     uncorrectable != 0,
                     corrected != 0
                     ));
    bw_report::check(record.items[trailer+1] == total_hits, $sformatf(
                     "event %0d: T1 %0d, expected %0d hits", id, record.items[trailer+1], total_hits
                     ));
    bw_report::check(record.items[trailer+2] == {8'h0, uncorrectable} &&
                     record.items[trailer+3] == {8'h0, corrected}, $sformatf(
                     "event %0d: T2 %08h T3 %08h, expected %06h and %06h",
                     id,
                     record.items[trailer+2],
                     record.items[trailer+3],
                     uncorrectable,
                     corrected
                     ));
    bw_report::check(record.items[trailer+4] == record.items[6] &&
                     record.items[trailer+5] == record.items[7], $sformatf(
                     "event %0d: T4 %08h and T5 %08h differ from H6 %08h and H7 %08h",
                     id,
                     record.items[trailer+4],
                     record.items[trailer+5],
                     record.items[6],
                     record.items[7]
                     ));
    bw_report::check(record.items[trailer+6] == {epoch, 8'h0, 8'(blocks)}, $sformatf(
                     "event %0d: T6 %08h, expected epoch %0d and %0d blocks",
                     id,
                     record.items[trailer+6],
                     epoch,
                     blocks
                     ));
    event_hit_items += total_hits;
  endfunction

  // Match one block's hits with the hits inside the window, slice by slice
  protected function void check_block(bw_record record, bw_trigger trigger, int link, int first,
                                      int count);
    int candidates[$];
    int candidate_slice[$];
    int candidate_position[$];
    bit candidate_unreadable[$];
    bit candidate_damaged[$];
    int cursor;
    bit [31:0] id;
    id = trigger.event_id;
    for (int k = trigger.first_slice; k <= trigger.last_slice; k++) begin
      int position;
      int unreadable;
      int damaged;
      bw_ecc_fault fault;
      if (!model.slice_hits.exists(k) || !model.in_mask(k, link)) continue;

      // Leave out a chain with an uncorrectable chain descriptor. Hits from an
      // uncorrectable page descriptor on may be missing, and hits of a page with an
      // uncorrectable data word may be sent as read.
      if (find_fault(k, link, ECC_CHAIN_UNCORRECTABLE) != null) continue;
      unreadable = unreadable_from(k, link);
      fault = find_fault(k, link, ECC_DATA_UNCORRECTABLE);
      damaged = fault == null ? -1 : fault.page;
      position = 0;
      for (int j = 0; j < model.slice_hits[k].size(); j++) begin
        tb_hit_t hit;
        int page;
        hit = model.hits[model.slice_hits[k][j]];
        if (hit.link != link) continue;
        page = position / 16;
        position++;
        if (hit.tick_time < trigger.window_start || hit.tick_time > trigger.window_end) continue;
        candidates.push_back(model.slice_hits[k][j]);
        candidate_slice.push_back(k);
        candidate_position.push_back(position - 1);
        candidate_unreadable.push_back(page >= unreadable);
        candidate_damaged.push_back(page == damaged);
      end
    end

    cursor = 0;
    for (int i = 0; i < count; i++) begin
      bit [31:0] item;
      bit matched;
      item = record.items[first+i];
      matched = 0;
      while (cursor < candidates.size()) begin
        int index;
        tb_hit_t hit;
        index = candidates[cursor];
        hit = model.hits[index];
        cursor++;
        if (item[30:19] == 12'(hit.tick_time - trigger.window_start) &&
            item[18:0] == hit.payload ||
            candidate_damaged[cursor-1] &&
            $countones(item[30:0] ^ {12'(hit.tick_time - trigger.window_start), hit.payload}) <= 2)
        begin
          event_has_hit[candidate_slice[cursor-1]] = 1;
          observe(record, index, 1);
          if (!note_cut(record, index, candidate_slice[cursor-1], candidate_position[cursor-1], 1))
            return;
          matched = 1;
          break;
        end
        if (candidate_unreadable[cursor-1]) continue;
        if (!skip_allowed(record, index, candidate_slice[cursor-1], candidate_position[cursor-1]))
          return;
      end
      if (!matched) begin
        fail(record, $sformatf(
             "event %0d link %0d: hit item %08h is not in the window or out of order", id, link,
             item));
        return;
      end
    end
    while (cursor < candidates.size()) begin
      cursor++;
      if (candidate_unreadable[cursor-1]) continue;
      if (!skip_allowed(record, candidates[cursor-1], candidate_slice[cursor-1],
                        candidate_position[cursor-1]))
        return;
    end
  endfunction

  // A hit inside the window but not in the event must be one the block could
  // drop, or one of a slice that admission control may have truncated
  protected function bit skip_allowed(bw_record record, int index, int k, int position);
    tb_hit_t hit;
    hit = model.hits[index];
    if (hit.commit_cycle < record.first_cycle && model.must_place(k, hit.commit_cycle) &&
        !admission.may_mask(k, hit.link, hit.commit_cycle)) begin
      if (truncation_of(k) == 1 || truncation_of(k) == 0 &&
          !admission.may_truncate(k, record.first_cycle)) begin
        fail(record, $sformatf(
             "event %0d link %0d: hit at %0h (window tick %0d) of slice %0d missing",
             record.items[1],
             hit.link,
             hit.tick_time,
             hit.tick_time - by_id[record.items[1]].window_start,
             model.run.first_id + k
             ));
        return 0;
      end
      event_missing[k] = 1;
      observe(record, index, 2);
      return note_cut(record, index, k, position, 0);
    end
    observe(record, index, 2);
    return 1;
  endfunction

  // Check one hit against the prefix rule of a truncated slice. A hit placed
  // after one that its slice's truncation dropped, on the same link, fails.
  protected function bit note_cut(bw_record record, int index, int k, int position, bit present);
    longint key;
    key = 24 * longint'(k) + model.hits[index].link;
    if (present) begin
      if (!cut_present.exists(key) || cut_present[key] < position) cut_present[key] = position;
    end else if (!cut_absent.exists(key) || cut_absent[key] > position)
      cut_absent[key] = position;
    if (!cut_present.exists(key) || !cut_absent.exists(key) || cut_present[key] < cut_absent[key])
      return 1;
    fail(record, $sformatf(
         "event %0d link %0d: slice %0d shows hit %0d of the link's hits in arrival order but lacks hit %0d",
         record.items[1],
         model.hits[index].link,
         model.run.first_id + k,
         cut_present[key],
         cut_absent[key]
         ));
    return 0;
  endfunction

  // Tell where a hit lies against the cut of its truncated slice: 1 at or
  // before a hit of its link shown in an event, 2 at or after one found
  // missing, and 0 when no event tells
  function byte cut_side(int k, int unsigned link, int position);
    longint key;
    key = 24 * longint'(k) + link;
    if (cut_present.exists(key) && position <= cut_present[key]) return 1;
    if (cut_absent.exists(key) && position >= cut_absent[key]) return 2;
    return 0;
  endfunction

  // Hits placed before a truncation stay in a triggered slice only when one of
  // its own hits found no page, never when it opened truncated
  function bit may_cut(int k, longint unsigned until_cycle);
    return admission.may_lack_page(k, until_cycle) && !admission.truncated_whole(k);
  endfunction

  function byte truncation_of(int k);
    return slice_truncation.exists(k) ? slice_truncation[k] : 0;
  endfunction

  // Close reasons a covered slice may have had in the block, as a mask of
  // bw_close_e values. The rules follow the slice scoreboard: either of
  // watermark and window depth within the allowance or under admission
  // control, any order with a STOP that meets the close, and a forced close
  // only while admission control may have been in overload.
  function bit [3:0] reasons_possible(int k, longint unsigned until_cycle,
                                      bit with_overload = 1);
    bw_run_info run;
    bw_close_e reason;
    bit [3:0] possible;
    run = model.run;
    reason = run.close_reason[k];
    possible = 4'b0001 << int'(reason);
    if (reason inside {CLOSE_WATERMARK, CLOSE_DEPTH} &&
        (run.reason_either.exists(k) && run.reason_either[k] ||
         with_overload && run.admission_either.exists(k)))
      possible |= 4'b0011;
    if (run.stopped && run.close_cycle[k] + model.depth_close_allowance_cycles > run.stop_cycle)
      possible |= (reason == CLOSE_STOP) ? 4'b1011 : 4'b1000;
    if (with_overload && admission.may_force(k, until_cycle)) possible |= 4'b0100;
    if (reasons_left.exists(k) && (possible & reasons_left[k]) != 0) possible &= reasons_left[k];
    return possible;
  endfunction

  // Flags 0 to 3 are the union over the covered slices. A flag that only one
  // slice can explain tells that slice's state, and a clear flag tells it for
  // every covered slice, so later events are held to what earlier ones showed.
  protected function void check_slice_flags(bw_trigger trigger, bit [7:0] flags, bw_record record);
    bit [7:0] must;
    bit [7:0] may;
    bit [7:0] plain_must;
    bit [7:0] plain_may;
    bit [3:0] reasons[int];
    bit [1:0] truncation[int];
    int explaining;
    int last_explaining;
    bit [31:0] id;
    id = record.items[1];
    must = trigger.clipped ? 8'h10 : 8'h00;
    may = 8'h20;
    plain_must = must;
    plain_may = may;

    // Gather what each slice may have been: truncation as {may be, may not be}
    for (int k = trigger.first_slice; k <= trigger.last_slice; k++) begin
      reasons[k] = reasons_possible(k, record.first_cycle);
      case (truncation_of(k))
        1: truncation[k] = 2'b01;
        2: truncation[k] = 2'b10;
        default: truncation[k] = {admission.may_truncate(k, record.first_cycle), 1'b1};
      endcase
      if (event_has_hit.exists(k) && !may_cut(k, record.first_cycle)) truncation[k] &= 2'b01;
      if (event_missing.exists(k)) truncation[k] &= 2'b10;
      if (truncation[k] == 0)
        fail(record, $sformatf("event %0d: slice %0d has hits in the event but was truncated or lost some",
                               id, model.run.first_id + k));
      if (truncation[k] == 2'b10) must[0] = 1;
      if (truncation[k][1]) may[0] = 1;
      for (int reason = 1; reason < 4; reason++) begin
        if (reasons[k] == 4'b0001 << reason) must[reason] = 1;
        if (reasons[k][reason]) may[reason] = 1;
      end

      // Judge the slice again as if overload had never been set
      begin
        bit [3:0] plain_reasons;
        bit [1:0] plain_truncation;
        plain_reasons = reasons_possible(k, record.first_cycle, 0);
        plain_truncation = truncation[k];
        if (truncation_of(k) == 0)
          plain_truncation &= {admission.may_lack_page(k, record.first_cycle), 1'b1};
        if (plain_truncation == 0) plain_must[7] = 1;
        if (plain_truncation == 2'b10) plain_must[0] = 1;
        if (plain_truncation[1]) plain_may[0] = 1;
        for (int reason = 1; reason < 4; reason++) begin
          if (plain_reasons == 4'b0001 << reason) plain_must[reason] = 1;
          if (plain_reasons[reason]) plain_may[reason] = 1;
        end
      end
    end
    bw_report::check((flags & must) == must && (flags & ~(must | may)) == 0, $sformatf(
                     "event %0d: flags %02h, required %02h, allowed %02h over slices %0d to %0d",
                     id, flags, must, must | may, model.run.first_id + trigger.first_slice,
                     model.run.first_id + trigger.last_slice));
    if (must[3:0] != 0) events_flags_required++;
    if ((flags & plain_must) != plain_must || (flags & ~(plain_must | plain_may)) != 0)
      overload_reliant.push_back(id);

    // Learn from the flags what the slices were
    explaining = 0;
    for (int k = trigger.first_slice; k <= trigger.last_slice; k++) begin
      if (!flags[0]) truncation[k] &= 2'b01;
      if (truncation[k][1]) begin
        explaining++;
        last_explaining = k;
      end
    end
    if (flags[0] && explaining == 1) truncation[last_explaining] = 2'b10;
    for (int k = trigger.first_slice; k <= trigger.last_slice; k++)
    if (truncation[k] == 2'b01) slice_truncation[k] = 1;
    else if (truncation[k] == 2'b10) begin
      slice_truncation[k] = 2;
      if (event_has_hit.exists(k)) cut_seen[k] = 1;
    end
    for (int reason = 1; reason < 4; reason++) begin
      explaining = 0;
      for (int k = trigger.first_slice; k <= trigger.last_slice; k++) begin
        if (!flags[reason]) reasons[k][reason] = 0;
        if (reasons[k][reason]) begin
          explaining++;
          last_explaining = k;
        end
      end
      if (flags[reason] && explaining == 1) reasons[last_explaining] = 4'b0001 << reason;
    end
    for (int k = trigger.first_slice; k <= trigger.last_slice; k++)
    if (reasons[k] != 0) reasons_left[k] = reasons[k];
  endfunction

  // H7 holds the links dead at the close of any covered slice. The model knows
  // each close's dead links, and a link whose timeout or return lies within the
  // allowance of that close may be either.
  protected function void check_dead_links(bw_trigger trigger, bw_record record);
    bit [23:0] must;
    bit [23:0] may;
    bit [23:0] seen;
    bit [23:0] slice_must[int];
    bit [23:0] slice_may[int];
    bw_run_info run;
    run = model.run;
    seen = record.items[7][23:0];
    must = 0;
    may = 0;
    for (int k = trigger.first_slice; k <= trigger.last_slice; k++) begin
      bit [23:0] dead;
      bit [23:0] either;
      dead = run.dead_at_close[k];
      either = run.dead_either.exists(k) ? run.dead_either[k] : '0;
      slice_must[k] = dead & ~either;
      slice_may[k] = dead | either;
      if (dead_known.exists(k)) begin
        slice_must[k] = (slice_must[k] & ~dead_known[k]) | (dead_value[k] & dead_known[k]);
        slice_may[k] = (slice_may[k] & ~dead_known[k]) | (dead_value[k] & dead_known[k]);
      end
      must |= slice_must[k];
      may |= slice_may[k];
    end
    bw_report::check(record.items[7][31:24] == 0 && (seen & must) == must && (seen & ~may) == 0,
                     $sformatf(
                     "event %0d: H7 %08h, required %06h, allowed %06h",
                     record.items[1],
                     record.items[7],
                     must,
                     may
                     ));
    if (seen != 0) events_with_dead++;
    if (must != 0) events_dead_required++;

    // Learn each slice's dead links where the event settles them
    for (int l = 0; l < 24; l++) begin
      int explaining;
      int last_explaining;
      explaining = 0;
      for (int k = trigger.first_slice; k <= trigger.last_slice; k++)
      if (slice_may[k][l]) begin
        explaining++;
        last_explaining = k;
      end
      for (int k = trigger.first_slice; k <= trigger.last_slice; k++) begin
        if (!dead_known.exists(k)) begin
          dead_known[k] = 0;
          dead_value[k] = 0;
        end
        if (!seen[l] || explaining == 1 && k == last_explaining) begin
          dead_known[k][l] = 1;
          dead_value[k][l] = seen[l];
        end
      end
    end
  endfunction

  // A hit is placed or not, so it is in every event whose window holds it, or in none
  protected function void observe(bw_record record, int index, byte state);
    if (hit_state.exists(index) && hit_state[index] != state)
      fail(record, $sformatf(
           "event %0d: link %0d hit at %0h is in one event and missing from another",
           record.items[1],
           model.hits[index].link,
           model.hits[index].tick_time
           ));
    hit_state[index] = state;
    if (state == 1) begin
      model.hits[index].found = 1;
      if (hit_events.exists(index)) hit_events[index]++;
      else hit_events[index] = 1;
    end
  endfunction

  // After the run has drained: every accepted trigger sent, flag 5 where due
  function void check_run_end();
    int flagged[$];
    int range_low[$];
    int range_high[$];
    int accepted_count;
    resolve_all();
    accepted_count = int'(next_id);
    foreach (received[id])
      fail(received[id], $sformatf("event %0d matches no accepted trigger (%0d accepted)", id,
                                   next_id));
    foreach (triggers[i]) begin
      if (triggers[i].outcome == TRIG_PENDING)
        bw_report::error($sformatf(
                         "trigger %0d at %0h was never resolved", i, triggers[i].trigger_time));
      if (triggers[i].outcome == TRIG_ACCEPTED)
        bw_report::check(triggers[i].record != null, $sformatf(
                         "event %0d for the trigger at %0h was never sent",
                         triggers[i].event_id,
                         triggers[i].trigger_time
                         ));
    end

    // Flag 5 goes on the first event formed after the cycle of each overflow,
    // no earlier than its last slice closes and no later than its first beat
    for (int e = 0; e < accepted_count; e++)
    if (by_id[e].record != null && by_id[e].record.items[by_id[e].record.items.size()-TbTrailerItems][5])
      flagged.push_back(e);
    foreach (triggers[i]) begin
      int low;
      int high;
      longint unsigned judged;
      longint unsigned latest;
      bit found;
      if (triggers[i].outcome != TRIG_OVERFLOWED && !triggers[i].overflow_or_ignored) continue;
      judged = triggers[i].cycle + 4;
      latest = triggers[i].drop_latest > judged ? triggers[i].drop_latest : judged;
      low = 0;
      high = accepted_count;
      for (int e = 0; e < accepted_count; e++) begin
        if (by_id[e].record != null && by_id[e].record.first_cycle <= judged) low = e + 1;
        if (high == accepted_count && earliest_dispatch(by_id[e]) > latest) high = e;
      end
      range_low.push_back(low);
      range_high.push_back(high);
      found = 0;
      foreach (flagged[f]) if (flagged[f] >= low && flagged[f] <= high) found = 1;
      bw_report::check(found || low >= accepted_count || triggers[i].overflow_or_ignored, $sformatf(
                       "overflow of the trigger at %0h: no event %0d to %0d has flag 5",
                       triggers[i].trigger_time,
                       low,
                       high
                       ));
    end
    foreach (flagged[f]) begin
      bit explained;
      explained = 0;
      foreach (range_low[r]) if (flagged[f] >= range_low[r] && flagged[f] <= range_high[r]) explained = 1;
      bw_report::check(explained, $sformatf("event %0d has flag 5 after no overflow", flagged[f]));
    end
    $display("[%0d] event model: %0d events, %0d with close flags required, %0d with dead links required, %0d with dead links, %0d truncated slices shown with hits placed before the cut",
             clock.cycle, events, events_flags_required, events_dead_required, events_with_dead,
             cut_seen.size());
  endfunction

  // The run had no overload, so no event may lean on the allowances of overload
  function void check_no_overload();
    foreach (overload_reliant[i])
      bw_report::error($sformatf(
                       "event %0d: its flags or missing hits need an overload, and OVERLOAD_ENTRIES is zero",
                       overload_reliant[i]));
    $display("[%0d] event model: no overload in the run, %0d events judged again without its allowances",
             clock.cycle, events);
  endfunction

  // No event is formed before its trigger is judged and its slices closed
  protected function longint unsigned earliest_dispatch(bw_trigger trigger);
    longint unsigned earliest;
    earliest = trigger.cycle + 4;
    if (model.run.close_cycle.exists(trigger.last_slice) &&
        model.run.close_cycle[trigger.last_slice] > earliest)
      earliest = model.run.close_cycle[trigger.last_slice];
    return earliest;
  endfunction

  function int unsigned hits_in_events(int unsigned count);
    int unsigned total;
    foreach (hit_events[i]) if (hit_events[i] >= count) total++;
    return total;
  endfunction

  // Print throughput against the beat rate of the uplinks
  function void report_rate(int unsigned uplinks);
    real seconds;
    real beats_possible;
    if (events < 2 || last_event_cycle <= first_event_cycle) return;
    seconds = real'(last_event_cycle - first_event_cycle) / 600.0e6;
    beats_possible = real'(last_event_cycle - first_event_cycle) / 3.75 * uplinks;
    $display("events: %0d in %0.1f us, %0.0f events per second, %0.1f beats per event, %0.1f%% of %0d uplinks",
             events, seconds * 1.0e6, real'(events) / seconds, real'(event_beats) / events,
             100.0 * real'(event_beats) / beats_possible, uplinks);
  endfunction
endclass
