// Environment for triggered-mode tests

localparam int IrqTriggerDropped = 10;

// Bounds of admission control for runs that mix streaming and triggered
// epochs. Pages in use are bounded from above by ceil(h / 16) for every slice
// and link not yet released, plus the ready queue and a slack. A streaming
// slice counts until some time after its record, a triggered slice until some
// time after the horizon has passed its end plus the largest before of its
// own and every later triggered epoch and every trigger before that has been
// sent as an event. Slices are released in ID order. Overload may be on from
// the tick that bound reaches HIGH, or the slot bound the reserve, until it
// falls below LOW with slots free, and for a while after, because waiting
// items keep overload set until the window has caught up.
class bw_trig_admission extends bw_event_admission;
  bw_env env;
  bw_event_model events;

  // Settings
  longint unsigned release_margin = 3000;
  int unsigned page_slack = 40;

  // The window catches up by one close at a time, up to the 32 slices of the
  // slot ring at 60 cycles each, after the 3,100 cycles in which the
  // receivers drain
  longint unsigned catch_up_cycles = 3100 + 32 * 60;

  // Page and slot bounds
  protected int hits_scanned;
  protected int unsigned link_hits[longint];
  protected int unsigned slice_pages[int];
  protected bit slice_capped[int];
  protected longint unsigned release_due[int];
  protected longint unsigned record_last[int];
  protected int release_cursor;
  protected longint unsigned last_due;
  protected int trigger_cursor;
  int oldest_unreleased;
  int pages_upper;
  int pages_upper_peak;
  int slots_upper_peak;
  protected bit pressure;
  protected bit pressure_seen;
  protected longint unsigned pressure_cycle;
  bit may_overload;
  longint unsigned overload_ticks;

  // Cycle by which each epoch's commit had surely been armed
  protected longint unsigned armed_by[$];

  // Slices that surely opened while overload was set, under their own TRUNCATE policy
  bit required[int];

  // One sample per tick
  protected longint unsigned sample_cycles[$];
  protected bit sample_overload[$];
  protected bit sample_truncate_policy[$];
  protected int sample_pages[$];
  protected int sample_low[$];
  protected int sample_rule_bound[$];

  // Page bound of the admission rules, its largest value since the environment
  // was built and its smallest in this run
  int rule_bound;
  int rule_bound_peak;
  int rule_bound_low;

  function new(bw_env env, bw_event_model events);
    this.env = env;
    this.events = events;
    restart();
  endfunction

  function void restart();
    hits_scanned = env.model.hits.size();
    link_hits.delete();
    slice_pages.delete();
    slice_capped.delete();
    release_due.delete();
    record_last.delete();
    release_cursor = 0;
    last_due = 0;
    trigger_cursor = 0;
    oldest_unreleased = 0;
    pages_upper = 16;
    pressure = 0;
    pressure_seen = 0;
    may_overload = 0;
    sample_cycles.delete();
    sample_overload.delete();
    sample_truncate_policy.delete();
    sample_pages.delete();
    sample_low.delete();
    sample_rule_bound.delete();
    rule_bound = 8192;
    rule_bound_low = 8192;
    armed_by.delete();
    required.delete();
  endfunction

  // A streaming slice's record has ended. A truncated record tells in T1 how
  // many hits had pages, and a slice truncated at its open had none, so cap
  // the slice's pages there.
  function void record_seen(int k, bw_record record);
    int trailer;
    int unsigned cap;
    record_last[k] = record.last_cycle;
    trailer = record.items.size() - TbTrailerItems;
    if (trailer < TbHeaderItems || !record.items[trailer][0] || k < oldest_unreleased) return;
    cap = record.items[trailer+1] / 16 + ((record.items[trailer+1] == 0) ? 0 :
        $countones(env.model.set_of(k).link_mask));
    if (!slice_pages.exists(k)) slice_pages[k] = 0;
    if (slice_pages[k] > cap) begin
      pages_upper -= int'(slice_pages[k] - cap);
      slice_pages[k] = cap;
    end
    slice_capped[k] = 1;
  endfunction

  function int slots_used_upper();
    if (env.model.run == null) return 0;
    return env.model.run.newest + 2 - oldest_unreleased;
  endfunction

  // Bring the bounds up to date, once per tick
  function void sample();
    bw_run_info run;
    tb_param_set_t set;
    int high;
    int low;
    int reserve;
    bit truncate_policy;
    run = env.model.run;
    if (run == null) return;
    scan_hits();
    schedule_releases(run);
    release_slices();

    // Take thresholds, reserve and policy from every slice that may be the newest open one
    high = 8192;
    low = 8192;
    reserve = 0;
    truncate_policy = 0;
    for (int k = oldest_unreleased; k <= run.newest + 1; k++) begin
      set = env.model.set_of(k);
      if (int'(set.high) < high) high = set.high;
      if (int'(set.low) < low) low = set.low;
      if (80 / int'(set.slice_ticks) + 3 > reserve) reserve = 80 / set.slice_ticks + 3;
      if (set.policy == 1'b1) truncate_policy = 1;
    end
    if (pages_upper + int'(page_slack) >= high || slots_used_upper() >= 32 - reserve) pressure = 1;
    else if (pages_upper + int'(page_slack) < low) pressure = 0;
    if (pressure) begin
      pressure_seen = 1;
      pressure_cycle = env.clock.cycle;
    end
    may_overload = pressure || pressure_seen && env.clock.cycle <= pressure_cycle + catch_up_cycles;
    if (may_overload) begin
      overload_ticks++;
      env.model.note_admission(env.clock.cycle);
    end
    if (pages_upper + int'(page_slack) > pages_upper_peak)
      pages_upper_peak = pages_upper + page_slack;
    if (slots_used_upper() > slots_upper_peak) slots_upper_peak = slots_used_upper();
    rule_bound = rules_page_bound(run);
    if (rule_bound > rule_bound_peak) rule_bound_peak = rule_bound;
    if (rule_bound < rule_bound_low) rule_bound_low = rule_bound;
    sample_cycles.push_back(env.clock.cycle);
    sample_overload.push_back(may_overload);
    sample_truncate_policy.push_back(truncate_policy);
    sample_pages.push_back(pages_upper + page_slack);
    sample_low.push_back(low);
    sample_rule_bound.push_back(rule_bound);
  endfunction

  // Bound PAGES_USED by the admission rules over the sets of the slices that
  // may still be the newest open one or hold pages. Under HOLD the pages stop at
  // HIGH plus the headroom of check 4, under TRUNCATE the slices open when
  // overload is set can still fill the whole window, and where both policies
  // meet both terms apply. A front end that does not obey hold within 80 ticks
  // leaves no bound but the buffer itself.
  protected function int rules_page_bound(bw_run_info run);
    tb_param_set_t set;
    bit [23:0] links;
    int high;
    int depth;
    int slice_pages;
    int boundaries;
    int bound;
    bit any_hold;
    bit any_truncate;
    links = 0;
    high = 0;
    depth = 0;
    slice_pages = 0;
    boundaries = 0;
    any_hold = 0;
    any_truncate = 0;
    for (int k = oldest_unreleased; k <= run.newest + 1; k++) begin
      int pages;
      set = env.model.set_of(k);
      links |= set.link_mask;
      pages = $countones(set.link_mask) * (int'(set.slice_ticks) / 16 + 1);
      if (int'(set.high) > high) high = set.high;
      if (int'(set.window) > depth) depth = set.window;
      if (pages > slice_pages) slice_pages = pages;
      if (1 + 79 / int'(set.slice_ticks) > boundaries) boundaries = 1 + 79 / set.slice_ticks;
      if (set.policy == 1'b1) any_truncate = 1;
      else any_hold = 1;
    end
    bound = high + 16;
    if (any_hold) begin
      foreach (env.fe[l])
      if (env.fe[l].ignore_hold || env.fe[l].hold_reaction > 80) return 8192;
      bound += $countones(links) * (14 + boundaries);
    end
    if (any_truncate) bound += depth * slice_pages;
    return (bound > 8192) ? 8192 : bound;
  endfunction

  // Largest rule bound since a cycle, for a register read that began then
  function int rule_bound_since(longint unsigned cycle);
    int largest;
    largest = rule_bound;
    for (int i = sample_rule_bound.size() - 1; i >= 0 && sample_cycles[i] + 15 >= cycle; i--)
    if (sample_rule_bound[i] > largest) largest = sample_rule_bound[i];
    return largest;
  endfunction

  // Add a page for every 16th hit of a slice and link in its mask
  protected function void scan_hits();
    while (hits_scanned < env.model.hits.size()) begin
      tb_hit_t hit;
      int k;
      longint key;
      hit = env.model.hits[hits_scanned];
      hits_scanned++;
      k = hit.slice_index;
      if (hit.generation != env.model.generation || k < 0 || k < oldest_unreleased) continue;
      if (!env.model.in_mask(k, hit.link) || slice_capped.exists(k)) continue;
      key = 24 * longint'(k) + hit.link;
      if (!slice_pages.exists(k)) slice_pages[k] = 0;
      if (!link_hits.exists(key)) link_hits[key] = 0;
      if (link_hits[key] % 16 == 0) begin
        slice_pages[k]++;
        pages_upper++;
      end
      link_hits[key]++;
    end
  endfunction

  // Give each slice, in ID order, the cycle by which it has surely been released
  protected function void schedule_releases(bw_run_info run);
    while (release_cursor <= run.newest) begin
      int k;
      longint unsigned ready;
      k = release_cursor;
      if (env.model.set_of(k).mode == 1'b0) begin
        if (!record_last.exists(k)) break;
        ready = record_last[k];
      end else begin
        if (!triggered_done(run, k)) break;
        ready = env.clock.cycle;
      end
      if (ready + release_margin > last_due) last_due = ready + release_margin;
      release_due[k] = last_due;
      release_cursor++;
    end
  endfunction

  // No trigger can reach a kept slice any more, and every event that could has been sent
  protected function bit triggered_done(bw_run_info run, int k);
    tb_time_t floor;
    tb_time_t horizon;
    int unsigned largest;
    largest = 0;
    for (int e = env.model.epoch_of(k); e < run.sets.size(); e++)
    if (run.sets[e].mode == 1'b1 && run.sets[e].trigger_before > largest)
      largest = run.sets[e].trigger_before;
    floor = env.model.slice_end(k) + largest;
    horizon = (env.clock.now > events.trigger_latency) ? env.clock.now - events.trigger_latency : 0;
    if (horizon < floor && !run.stopped) return 0;
    while (trigger_cursor < events.triggers.size()) begin
      bw_trigger trigger;
      trigger = events.triggers[trigger_cursor];
      if (trigger.outcome == TRIG_PENDING) break;
      if (trigger.outcome == TRIG_ACCEPTED && trigger.record == null) break;
      trigger_cursor++;
    end
    return trigger_cursor >= events.triggers.size() ||
        events.triggers[trigger_cursor].trigger_time >= floor;
  endfunction

  protected function void release_slices();
    while (release_due.exists(oldest_unreleased) &&
           release_due[oldest_unreleased] <= env.clock.cycle) begin
      int k;
      k = oldest_unreleased;
      if (slice_pages.exists(k)) pages_upper -= slice_pages[k];
      for (int l = 0; l < 24; l++) link_hits.delete(24 * longint'(k) + l);
      slice_pages.delete(k);
      slice_capped.delete(k);
      release_due.delete(k);
      oldest_unreleased++;
    end
  endfunction

  // No link runs ahead of local time, so slice k opens no earlier than local
  // time reaching its start less D periods, with 2,000 cycles for TIME steps
  function longint unsigned opening_lower_bound(int k);
    tb_param_set_t set;
    tb_time_t open_tick;
    tb_time_t start;
    longint ticks_ahead;
    longint earliest;
    set = env.model.set_of(k);
    start = env.model.slice_start(k);
    ticks_ahead = longint'(set.window) * set.slice_ticks;
    open_tick = (start > tb_time_t'(ticks_ahead)) ? start - tb_time_t'(ticks_ahead) : 0;
    if (env.clock.now <= open_tick) return env.clock.cycle;
    earliest = longint'(env.clock.cycle) - 15 * longint'(env.clock.now - open_tick) - 2000;
    return (earliest < 0) ? 0 : longint'(earliest);
  endfunction

  // A slice is truncated at its open while overload is set, under its own
  // TRUNCATE policy or after a waiting hit of it was dropped under the newest
  // slice's TRUNCATE policy, or when a hit of it finds no page. All of these
  // happen between its earliest opening and its close, which comes before
  // the given cycle.
  virtual function bit may_truncate(int k, longint unsigned until_cycle);
    bit own_policy;
    if (required.exists(k)) return 1;
    own_policy = env.model.set_of(k).policy;
    for (int i = first_sample(opening_lower_bound(k));
         i < sample_cycles.size() && sample_cycles[i] <= until_cycle;
         i++) begin
      if (sample_overload[i] && (own_policy || sample_truncate_policy[i])) return 1;
      if (page_out(i)) return 1;
    end
    return 0;
  endfunction

  virtual function bit may_lack_page(int k, longint unsigned until_cycle);
    for (int i = first_sample(opening_lower_bound(k));
         i < sample_cycles.size() && sample_cycles[i] <= until_cycle;
         i++)
    if (page_out(i)) return 1;
    return 0;
  endfunction

  virtual function bit truncated_whole(int k);
    return required.exists(k);
  endfunction

  // The buffer may have run out of pages in a sample: the model's count and the
  // rule bound both reach the buffer, less the ready queue
  protected function bit page_out(int i);
    return sample_pages[i] >= 8192 - 16 && sample_rule_bound[i] >= 8192 - 16;
  endfunction

  // A hit beyond the window is masked when its link is in neither the mask its
  // own slice will open with nor an open slice's mask. Once a commit is armed,
  // that mask is the armed one for every slice from its target on, so a link
  // that the commit adds back has its hits wait. The hit must therefore have
  // been presented before the commit that followed an epoch leaving the link
  // out was armed. The arm is taken as the cycle the test saw the commit
  // accepted, which is no earlier than the block's arm.
  virtual function bit may_mask(int k, int unsigned link, longint unsigned commit_cycle);
    bw_run_info run;
    run = env.model.run;
    for (int e = env.model.epoch_of(k) - 1; e >= 0; e--)
    if (!run.sets[e].link_mask[link] && e + 1 < armed_by.size() && commit_cycle < armed_by[e+1])
      return 1;
    return 0;
  endfunction

  // Note the cycle each commit was seen accepted, as the model takes it
  function void note_commits();
    if (env.model.run == null) return;
    while (armed_by.size() < env.model.run.sets.size()) armed_by.push_back(env.clock.cycle);
  endfunction

  // Find the first sample that covers a cycle
  protected function int first_sample(longint unsigned cycle);
    int low;
    int high;
    low = 0;
    high = sample_cycles.size();
    while (low < high) begin
      int middle;
      middle = (low + high) / 2;
      if (sample_cycles[middle] + 15 >= cycle) high = middle;
      else low = middle + 1;
    end
    return low;
  endfunction

  // A forced close needs overload with the pages at or above LOW
  virtual function bit may_force(int k, longint unsigned until_cycle);
    for (int i = first_sample(opening_lower_bound(k));
         i < sample_cycles.size() && sample_cycles[i] <= until_cycle;
         i++)
    if (sample_overload[i] && sample_pages[i] >= sample_low[i]) return 1;
    return 0;
  endfunction
endclass

// Overload entries, STATUS and the newest opened slice, read in that order at
// the start of a span and in the reverse order at its end
typedef struct {
  bit [31:0] entries;
  bit [31:0] status;
  bit [31:0] newest;
  longint unsigned cycle;
} tb_overload_snapshot_t;

class bw_trig_env extends bw_env;
  bw_timing_model timing;
  bw_event_model events;
  bw_trig_admission admission;

  // PAGES_PEAK is written after each sample, so each read covers one span
  protected longint unsigned peak_span_start;
  protected bit peak_span_open;

  function new(string name, virtual bw_phy_if phy, virtual bw_uplink_if up,
               virtual bw_timing_if tim, virtual bw_apb_if apb, virtual bw_ctl_if ctl);
    super.new(name, phy, up, tim, apb, ctl);
    timing = new(tim, clock);
    events = new(model, clock);
    admission = new(this, events);
    events.admission = admission;

    // Slice records are truncated only where admission control allows it, checked here
    scoreboard.allow_truncation = 1;

    // Judge hold against the admission bounds instead, see check_hold_epochs
    check_hold = 0;
  endfunction

  // Let the timing model drive the stream and tell the event model
  protected virtual function void drive_timing();
    tb_trigger_msg_t message;
    timing.enabled = timing_enabled;
    timing.time_interval = time_interval;
    if (timing.step(message)) events.trigger_sent(message);
    admission.note_commits();
    events.tick();
    if (clock.phase == 0 && !clock.core_in_reset) admission.sample();
    if (!clock.core_in_reset && ctl.rst_n && clock.cycle > reset_release_cycle + 20)
      check_hold_epochs();
  endfunction

  // Hold is raised only during a run, under the HOLD policy of the block's
  // newest open slice, on any link whatever the masks. While the block's window
  // is stuck, idles move the model's window far ahead, so the block's newest
  // slice is bounded from below by the slices not yet surely released.
  protected function void check_hold_epochs();
    bw_run_info run;
    bit any_hold_policy;
    int first;
    if (phy.hold == 0) return;
    model.note_admission(clock.cycle);
    run = model.run;
    if (run == null || (run.drained && clock.cycle > run.drained_cycle + 4)) begin
      bw_report::check(0, $sformatf("fe_hold %06h raised outside a run", phy.hold));
      return;
    end
    first = (admission.oldest_unreleased > 0) ? admission.oldest_unreleased - 1 : 0;
    any_hold_policy = 0;
    for (int e = model.epoch_of(first); e <= model.epoch_of(run.newest + 1); e++)
    if (run.sets[e].policy == 1'b0) any_hold_policy = 1;
    bw_report::check(any_hold_policy, $sformatf(
                     "fe_hold %06h raised with no HOLD epoch open", phy.hold));
  endfunction

  // Send event records to the event model and slice records to the scoreboard
  protected virtual function void take_record(bw_record record);
    if (record.items.size() != 0 && record.items[0][27:24] == 4'h1) events.add(record);
    else begin
      events.check_slice_record(record);
      check_slice_admission(record);
      scoreboard.add(record);
    end
  endfunction

  // Read STATUS every few ticks until overload is set, at most 400 times
  task wait_overload(int unsigned poll_ticks);
    bit [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      wait_ticks(poll_ticks);
      rc.read(RegStatus, status);
      polls++;
    end while (!status[16] && polls < 400);
    bw_report::check(status[16], "no overload with every uplink in XOFF");
    $display("[%0d] overload set", clock.cycle);
  endtask

  // Start a span in which overload may be shown to hold throughout
  task overload_span_start(output tb_overload_snapshot_t start);
    rc.read(RegOverloadEntries, start.entries);
    rc.read(RegStatus, start.status);
    rc.read(RegNewestSlice, start.newest);
    start.cycle = clock.cycle;
  endtask

  // End the span. Overload set at both STATUS reads with no entry between them
  // held throughout, so every slice opened after the first NEWEST_SLICE read
  // and by the second opened while overload was set, and must be truncated
  // whole if its own policy is TRUNCATE.
  task overload_span_end(tb_overload_snapshot_t start, output int unsigned required_count);
    tb_overload_snapshot_t finish;
    required_count = 0;
    rc.read(RegNewestSlice, finish.newest);
    rc.read(RegStatus, finish.status);
    rc.read(RegOverloadEntries, finish.entries);
    finish.cycle = clock.cycle;
    $display("[%0d] %s: overload %0d to %0d, entries %0d to %0d, slices %0d to %0d opened",
             clock.cycle, name, start.status[16], finish.status[16], start.entries,
             finish.entries, start.newest + 1, finish.newest);
    if (!start.status[16] || !finish.status[16] || start.entries != finish.entries) return;
    for (bit [31:0] id = start.newest + 1; tb_id_after(id, start.newest) &&
         !tb_id_after(id, finish.newest); id++) begin
      int k;
      k = int'(id - model.run.first_id);
      if (k < 0 || k > model.run.newest || model.set_of(k).policy != 1'b1) continue;
      require_truncation(k);
      required_count++;
    end
  endtask

  // Note a slice that must be truncated whole, and check what was already seen of it
  function void require_truncation(int k);
    bw_run_info run;
    run = model.run;
    admission.required[k] = 1;
    if (model.set_of(k).mode == 1'b0) begin
      if (run.seen.exists(k))
        bw_report::check(run.truncated.exists(k), $sformatf(
                         "slice %0d opened during overload under TRUNCATE but was sent whole",
                         run.first_id + k));
      return;
    end
    bw_report::check(events.truncation_of(k) != 1, $sformatf(
                     "triggered slice %0d opened during overload under TRUNCATE but an event showed it whole",
                     run.first_id + k));
    events.slice_truncation[k] = 2;
  endfunction

  // Judge a slice record's truncation and forced close against admission control.
  // A forced close ends the slice early, so the model closes it at the earliest
  // cycle it could have opened before the scoreboard checks its hits.
  protected function void check_slice_admission(bw_record record);
    bw_run_info run;
    bit [7:0] flags;
    int k;
    run = model.run;
    if (run == null || record.items.size() < TbHeaderItems + TbTrailerItems) return;
    k = int'(record.items[1] - run.first_id);
    if (k < 0 || k > run.newest) return;
    admission.record_seen(k, record);
    flags = record.items[record.items.size()-TbTrailerItems][7:0];
    if (admission.required.exists(k))
      bw_report::check(flags[0], $sformatf(
                       "slice %0d opened during overload under TRUNCATE but was sent whole",
                       record.items[1]));
    if (flags[0])
      bw_report::check(admission.may_truncate(k, record.last_cycle), $sformatf(
                       "slice %0d truncated while admission control cannot have been in overload",
                       record.items[1]));
    if (flags[2]) begin
      bw_report::check(admission.may_force(k, record.last_cycle), $sformatf(
                       "slice %0d forced closed while admission control cannot have been in overload with LOW pages",
                       record.items[1]));
      model.admission_close(k, admission.opening_lower_bound(k));
    end
  endfunction

  task core_reset(int unsigned cycles);
    super.core_reset(cycles);
    peak_span_open = 0;
    events.core_reset();
    admission.restart();
    timing.restart();
  endtask

  task start_run(tb_param_set_t set, tb_time_t start_time, bit [31:0] first_id);
    peak_span_open = 0;
    timing.restart();
    super.start_run(set, start_time, first_id);
    if (model.run != null) events.run_started(model.run.start_cycle);
    admission.restart();
  endtask

  // Write TRIGGER_LATENCY and report whether it was refused
  task set_trigger_latency(int unsigned value, output bit refused);
    bit [31:0] unused;
    rc.access(1'b1, RegTriggerLatency, value, 4'hF, unused, refused);
    if (!refused) events.trigger_latency = value;
    $display("[%0d] %s: TRIGGER_LATENCY %0d %s", clock.cycle, name, value,
             refused ? "refused" : "written");
  endtask

  // Queue a trigger and wait until the timing stream has sent it
  task send_trigger(tb_time_t trigger_time);
    timing.schedule(trigger_time, clock.cycle);
    wait_triggers_sent();
  endtask

  task wait_triggers_sent();
    while (timing.queued() != 0) @(posedge phy.clk);
    repeat (8) @(posedge phy.clk);
  endtask

  // Wait until local time has passed a tick
  task wait_until(tb_time_t tick);
    while (clock.now < tick) @(posedge phy.clk);
  endtask

  // Compare the trigger counters and interrupt cause 10 with the model.
  // A trigger whose pending count the bounds left open, and that would have
  // been ignored, leaves no event, so it may count as overflowed or ignored.
  task check_trigger_counters();
    bit [31:0] value[4];
    bit [31:0] irq;
    int unsigned either;
    int unsigned dropped;
    string names[4];
    events.resolve_all();
    either = events.overflowed_or_ignored;
    names = '{"TRIG_ACCEPTED", "TRIG_LATE", "TRIG_OVERFLOWED", "TRIG_IGNORED"};
    for (int i = 0; i < 4; i++) rc.read(RegTrigAccepted + 12'(4 * i), value[i]);
    bw_report::check(value[0] == events.accepted, $sformatf(
                     "%s %0d, expected %0d", names[0], value[0], events.accepted));
    bw_report::check(value[1] == events.late, $sformatf(
                     "%s %0d, expected %0d", names[1], value[1], events.late));
    bw_report::check(value[2] >= events.overflowed && value[2] <= events.overflowed + either,
                     $sformatf(
                     "%s %0d, expected %0d to %0d", names[2], value[2], events.overflowed,
                     events.overflowed + either
                     ));
    bw_report::check(value[3] >= events.ignored && value[3] <= events.ignored + either &&
                     value[2] + value[3] == events.overflowed + events.ignored + either,
                     $sformatf(
                     "%s %0d, expected %0d to %0d with %0d overflowed",
                     names[3],
                     value[3],
                     events.ignored,
                     events.ignored + either,
                     value[2]
                     ));
    rc.read(RegIrqStatus, irq);
    dropped = events.late + (either != 0 ? value[2] : events.overflowed);
    bw_report::check(irq[IrqTriggerDropped] == (dropped != 0), $sformatf(
                     "IRQ_STATUS %08h with %0d triggers late or overflowed", irq, dropped));
    $display("[%0d] %s: triggers accepted %0d, late %0d, overflowed %0d, ignored %0d", clock.cycle,
             name, value[0], value[1], value[2], value[3]);
    $display("[%0d] %s: overflow check exact for %0d admitted and %0d dropped, %0d from the events, %0d drops among triggers at one time",
             clock.cycle, name, events.admitted_by_bounds, events.overflowed_by_bounds,
             events.decided_by_stream, events.twin_drops);
  endtask

  // Tell whether a slice was, or may have been, truncated
  function bit slice_truncated(int k);
    if (model.set_of(k).mode == 1'b0) return model.run.truncated.exists(k);
    return events.truncation_of(k) == 2;
  endfunction

  // Keep the answers of one cycle, because every hit of a slice asks
  protected bit may_truncate_memo[int];
  protected longint unsigned memo_cycle;

  function bit slice_may_be_truncated(int k);
    if (model.set_of(k).mode == 1'b0) return model.run.truncated.exists(k);
    case (events.truncation_of(k))
      1: return 0;
      2: return 1;
      default: begin
        if (memo_cycle != clock.cycle) begin
          may_truncate_memo.delete();
          memo_cycle = clock.cycle;
        end
        if (!may_truncate_memo.exists(k)) may_truncate_memo[k] = admission.may_truncate(k, clock.cycle);
        return may_truncate_memo[k];
      end
    endcase
  endfunction

  protected bit may_cut_memo[int];

  function bit slice_may_cut(int k);
    if (!may_cut_memo.exists(k)) may_cut_memo[k] = events.may_cut(k, clock.cycle);
    return may_cut_memo[k];
  endfunction

  // Hit outcomes, as bit positions of a mask
  localparam int OutcomePlaced = 0;
  localparam int OutcomeStale = 1;
  localparam int OutcomeMasked = 2;
  localparam int OutcomeTruncated = 3;
  localparam int OutcomePrerun = 4;

  protected function bit [4:0] hit_outcomes(int index, int position);
    tb_hit_t hit;
    bw_run_info run;
    bit [4:0] outcomes;
    bit must;
    bit lagged;
    int k;
    run = model.run;
    hit = model.hits[index];
    k = hit.slice_index;
    if (k == -1) return 5'b1 << OutcomePrerun;
    if (k == -2) return (hit.tick_time < run.start_time) ? 5'b1 << OutcomePrerun : 5'b1 << OutcomeStale;
    if (k > run.newest) return 5'b1 << OutcomeMasked;
    must = model.must_place(k, hit.commit_cycle);

    // A hit dropped while waiting counts as truncated even outside its slice's mask
    if (!model.in_mask(k, hit.link)) begin
      outcomes = 5'b1 << OutcomeMasked;
      if (!must) outcomes[OutcomeStale] = 1;
      if (slice_may_be_truncated(k)) outcomes[OutcomeTruncated] = 1;
      return outcomes;
    end

    // Streaming slices: the record tells
    lagged = admission.may_mask(k, hit.link, hit.commit_cycle);
    if (model.set_of(k).mode == 1'b0) begin
      if (run.truncated.exists(k)) begin
        outcomes = 5'b1 << OutcomeTruncated;
        if (!model.must_place(k, hit.commit_cycle, hit.link)) outcomes[OutcomeStale] = 1;
        if (lagged) outcomes[OutcomeMasked] = 1;
        return outcomes;
      end
      if (hit.found) return 5'b1 << OutcomePlaced;
      if (lagged) return (5'b1 << OutcomeMasked) | (must ? 5'b0 : 5'b1 << OutcomeStale);
      if (must)
        bw_report::error($sformatf(
                         "link %0d hit at %0h of slice %0d was never sent",
                         hit.link,
                         hit.tick_time,
                         run.first_id + k
                         ));
      return 5'b1 << OutcomeStale;
    end

    // Triggered slices: the events tell where a window held the hit. Hits placed in
    // a slice before a hit of it found no page stay placed, because a triggered
    // slice is never emitted as a record. Those are a prefix of each link's hits,
    // so a hit before one shown in an event was placed, and a hit after one found
    // missing was not.
    outcomes = 0;
    if (!must) outcomes[OutcomeStale] = 1;
    if (lagged) outcomes[OutcomeMasked] = 1;
    if (slice_truncated(k)) begin
      if (hit.found) return 5'b1 << OutcomePlaced;
      case (events.cut_side(k, hit.link, position))
        1: return (5'b1 << OutcomePlaced) | (lagged ? 5'b1 << OutcomeMasked : 5'b0);
        2: outcomes[OutcomeTruncated] = 1;
        default: begin
          outcomes[OutcomeTruncated] = 1;
          if (slice_may_cut(k)) outcomes[OutcomePlaced] = 1;
        end
      endcase
      return outcomes;
    end
    // A hit missing from an event whose window holds it was never placed
    if (events.hit_state.exists(index)) begin
      if (hit.found) return 5'b1 << OutcomePlaced;
      if (slice_may_be_truncated(k)) outcomes[OutcomeTruncated] = 1;
      else if (must && !lagged)
        bw_report::error($sformatf(
                         "link %0d hit at %0h of slice %0d was never sent",
                         hit.link,
                         hit.tick_time,
                         run.first_id + k
                         ));
      if (outcomes == 0) outcomes[OutcomeStale] = 1;
      return outcomes;
    end
    outcomes[OutcomePlaced] = 1;
    if (slice_may_be_truncated(k)) outcomes[OutcomeTruncated] = 1;
    return outcomes;
  endfunction

  // Compare every link's hit outcomes, with triggered hits judged by the events.
  // A hit with one possible outcome sets both bounds of its counter, and one with
  // several raises the upper bound of each.
  task check_link_outcomes();
    tb_link_stats_t stats;
    int unsigned low[24][5];
    int unsigned high[24][5];
    int unsigned seen[5];
    int positions[int];
    string names[5];
    names = '{"SNAP_PLACED", "SNAP_STALE", "SNAP_MASKED", "SNAP_TRUNCATED", "SNAP_PRERUN"};

    // Number each link's hits of a slice in arrival order, as the event model does
    foreach (model.slice_hits[k]) begin
      int count[24];
      foreach (count[l]) count[l] = 0;
      for (int j = 0; j < model.slice_hits[k].size(); j++) begin
        int index;
        index = model.slice_hits[k][j];
        positions[index] = count[model.hits[index].link];
        count[model.hits[index].link]++;
      end
    end

    // Classify every hit of this reset generation
    may_cut_memo.delete();
    foreach (model.hits[i]) begin
      bit [4:0] outcomes;
      int link;
      if (model.hits[i].generation != model.generation) continue;
      link = model.hits[i].link;
      outcomes = hit_outcomes(i, positions.exists(i) ? positions[i] : 0);
      for (int o = 0; o < 5; o++) begin
        if (!outcomes[o]) continue;
        high[link][o]++;
        if ($countones(outcomes) == 1) low[link][o]++;
      end
    end

    // Read each link's snapshot and compare
    for (int l = 0; l < 24; l++) begin
      int unsigned outcomes;
      rc.read_link_stats(l, stats);
      outcomes = stats.placed + stats.stale + stats.masked + stats.truncated + stats.prerun;
      bw_report::check(stats.hits == mirror[l].hits && outcomes == stats.hits, $sformatf(
                       "link %0d: SNAP_HITS %0d, outcomes %0d, hits sent %0d",
                       l,
                       stats.hits,
                       outcomes,
                       mirror[l].hits
                       ));
      // Held links may lose idles to overflow while the window cannot move, but never a
      // frame, so every frame sent must be counted whatever the overflow count
      bw_report::check(stats.frames == mirror[l].frames, $sformatf(
                       "link %0d: SNAP_FRAMES %0d, expected %0d, %0d overflows",
                       l,
                       stats.frames,
                       mirror[l].frames,
                       stats.overflows
                       ));
      seen = '{stats.placed, stats.stale, stats.masked, stats.truncated, stats.prerun};
      for (int o = 0; o < 5; o++)
        bw_report::check(seen[o] >= low[l][o] && seen[o] <= high[l][o], $sformatf(
                         "link %0d: %s %0d, expected %0d to %0d",
                         l,
                         names[o],
                         seen[o],
                         low[l][o],
                         high[l][o]
                         ));
    end
  endtask

  // Every streaming slice sent once, no triggered slice sent, the buffer whole
  task check_slices_complete();
    bit [31:0] used;
    bit [31:0] free;
    bit [31:0] lost;
    int streaming;
    int triggered;
    bw_run_info run;
    run = model.run;
    for (int k = 0; k <= run.newest; k++) begin
      if (model.set_of(k).mode == 1'b0) begin
        streaming++;
        bw_report::check(run.seen.exists(k), $sformatf(
                         "streaming slice %0d was never sent", run.first_id + k));
      end else triggered++;
    end
    $display("[%0d] %s: %0d streaming slices, %0d triggered slices, %0d events, %0d event hits",
             clock.cycle, name, streaming, triggered, events.events, events.event_hit_items);
    rc.read(RegPagesUsed, used);
    rc.read(RegPagesFree, free);
    rc.read(RegPagesLost, lost);
    bw_report::check(used + free + lost == 8192 && lost == 0 && used <= 16, $sformatf(
                     "pages used %0d, free %0d, lost %0d after the run drained", used, free, lost));
  endtask

  // Every hit of the run placed: in its slice record, or in every event whose
  // window holds it. Otherwise its slice was truncated where admission control
  // allowed it, or it was stale under a close that admission control made, or it
  // reached the router so near its slice's close that the close may come first (a
  // dead link, or the depth-close allowance).
  function void check_no_loss_events();
    int unsigned lost;
    int unsigned streaming;
    int unsigned in_events;
    int unsigned outside;
    int unsigned truncated;
    int unsigned admission_stale;
    int unsigned close_stale;
    int unsigned lagged;
    foreach (model.hits[i]) begin
      tb_hit_t hit;
      int k;
      hit = model.hits[i];
      k = hit.slice_index;
      if (hit.generation != model.generation || k < 0) continue;
      if (k > model.run.newest || !model.in_mask(k, hit.link)) continue;
      if (model.set_of(k).mode == 1'b0) streaming++;
      else if (events.hit_state.exists(i)) in_events++;
      else begin
        outside++;
        continue;
      end
      if (hit.found) continue;
      if (slice_truncated(k)) truncated++;
      else if (admission.may_mask(k, hit.link, hit.commit_cycle)) lagged++;
      else if (model.run.admission_either.exists(k) &&
               !model.must_place(k, hit.commit_cycle, hit.link))
        admission_stale++;
      else if (!model.must_place(k, hit.commit_cycle, hit.link)) close_stale++;
      else begin
        lost++;
        if (lost <= 10)
          bw_report::error($sformatf(
                           "link %0d hit at %0h of slice %0d was not placed",
                           hit.link,
                           hit.tick_time,
                           model.run.first_id + k
                           ));
      end
    end
    bw_report::check(lost == 0, $sformatf("%0d hits lost", lost));
    $display("[%0d] %s: %0d hits in slice records, %0d in events, %0d in no event window",
             clock.cycle, name, streaming, in_events, outside);
    $display("[%0d] %s: %0d hits of truncated slices, %0d stale under admission control, %0d stale near their slice's close, %0d masked before a commit added their link back, %0d lost",
             clock.cycle, name, truncated, admission_stale, close_stale, lagged, lost);
  endfunction

  // The page bounds must hold: PAGES_USED now and PAGES_PEAK since the last
  // sample, or over the run at its end, against the model's page count and
  // against the bound of the admission rules. A sample without the peak leaves
  // PAGES_PEAK to run on.
  task check_page_bound(bit at_end = 0, bit with_peak = 1);
    bit [31:0] used;
    bit [31:0] peak;
    int bound;
    int rules;
    int peak_rules;
    longint unsigned asked;

    // Take PAGES_USED with the bounds of the cycles the read may have sampled
    bound = admission.pages_upper + int'(admission.page_slack);
    asked = clock.cycle;
    if (!at_end) begin
      rc.read(bw_adm_reg::PagesUsed, used);
      rules = admission.rule_bound_since(asked);
      bw_report::check(int'(used) <= bound, $sformatf(
                       "PAGES_USED %0d above the bound of %0d pages", used, bound));
      bw_report::check(int'(used) <= rules, $sformatf(
                       "PAGES_USED %0d above the admission rules' bound of %0d pages", used, rules));
      $display("[%0d] %s: PAGES_USED %0d against bounds of %0d by the model and %0d by the rules",
               clock.cycle, name, used, bound, rules);
    end

    // Take PAGES_PEAK over its span, then start the next span
    if (!with_peak) return;
    rc.read(bw_adm_reg::PagesPeak, peak);
    peak_rules = peak_span_open ? admission.rule_bound_since(peak_span_start) :
        admission.rule_bound_peak;
    bw_report::check(int'(peak) <= admission.pages_upper_peak, $sformatf(
                     "PAGES_PEAK %0d above the bound of %0d pages", peak,
                     admission.pages_upper_peak));
    bw_report::check(int'(peak) <= peak_rules, $sformatf(
                     "PAGES_PEAK %0d above the admission rules' bound of %0d pages since cycle %0d",
                     peak, peak_rules, peak_span_open ? peak_span_start : 0));
    $display("[%0d] %s: PAGES_PEAK %0d since cycle %0d against bounds of %0d by the model and %0d by the rules",
             clock.cycle, name, peak, peak_span_open ? peak_span_start : 0,
             admission.pages_upper_peak, peak_rules);
    if (at_end) return;
    peak_span_start = clock.cycle;
    peak_span_open = 1;
    rc.write(bw_adm_reg::PagesPeak, 32'h0);
  endtask

  // SLICES_TRUNCATED counts the slice records and events that showed truncation,
  // and may count kept slices whose truncation no event showed
  task check_truncation_count();
    bit [31:0] value;
    int unsigned known;
    int unsigned unknown;
    bw_run_info run;
    run = model.run;
    for (int k = 0; k <= run.newest; k++) begin
      if (slice_truncated(k)) known++;
      else if (model.set_of(k).mode == 1'b1 && events.truncation_of(k) == 0 &&
               admission.may_truncate(k, clock.cycle))
        unknown++;
    end
    rc.read(bw_adm_reg::SlicesTruncated, value);
    bw_report::check(value >= known && value <= known + unknown, $sformatf(
                     "SLICES_TRUNCATED %0d, expected %0d to %0d", value, known, known + unknown));
    $display("[%0d] %s: SLICES_TRUNCATED %0d, %0d slices seen truncated, %0d kept slices unseen, page bound peak %0d, slot bound peak %0d, overload possible for %0d ticks",
             clock.cycle, name, value, known, unknown, admission.pages_upper_peak,
             admission.slots_upper_peak, admission.overload_ticks);
  endtask

  // Quiesce, stop, drain and check slices, events, counters and the page bound
  task stop_and_check_events(int unsigned drain_polls = 2000);
    bit [31:0] entries;
    quiesce_links();
    rc.run_stop();
    rc.wait_drained(drain_polls);
    events.check_run_end();

    // With no overload entered since reset, judge every close and hit without its allowances
    rc.read(RegOverloadEntries, entries);
    if (entries == 0) begin
      events.check_no_overload();
      model.run.admission_either.delete();
    end
    check_slices_complete();
    check_link_outcomes();
    check_trigger_counters();
    check_page_bound(1);
  endtask
endclass
