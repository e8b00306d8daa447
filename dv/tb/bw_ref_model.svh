// Reference model of slices, link liveness and hit outcomes

// Error and check accounting shared by every component
class bw_report;
  static int unsigned errors;
  static int unsigned checks;
  static int unsigned max_printed = 40;

  static function void error(string message);
    errors++;
    if (errors <= max_printed) $error("%s", message);
  endfunction

  static function void check(bit condition, string message);
    checks++;
    if (!condition) error(message);
  endfunction
endclass

// Reasons a slice closes, as record flags 1 to 3 report them
typedef enum int {
  CLOSE_WATERMARK,
  CLOSE_DEPTH,
  CLOSE_FORCED,
  CLOSE_STOP
} bw_close_e;

// One run, from START to drained
class bw_run_info;
  int unsigned generation;
  tb_time_t start_time;
  bit [31:0] first_id;
  longint unsigned start_cycle;
  bit stopped;
  longint unsigned stop_cycle;
  tb_param_set_t sets[$];
  int first_index[$];
  tb_time_t epoch_start[$];
  int oldest;
  int newest;
  longint unsigned close_cycle[int];
  bit closed_by_stop[int];
  bw_close_e close_reason[int];
  bit reason_either[int];
  bit [23:0] dead_at_close[int];
  bit [23:0] dead_either[int];
  bit admission_either[int];
  bit drained;
  longint unsigned drained_cycle;
  bit reclosed[int];
  bit seen[int];
  bit truncated[int];
  int records;

  // What each record reported, for the hit outcome rules
  bw_close_e record_reason[int];
  bit [23:0] record_dead[int];
  longint unsigned record_first[int];
  longint unsigned record_last[int];
  int unsigned record_uplink[int];
  bit record_early[int];
  longint record_latency[int];
  int record_largest_block[int];
  int record_beats[int];

  // Link state of the run
  tb_time_t link_time[24];
  bit link_passed_any[24];

  // Age of each link: its newest time of the run, taken at the receiver input, and
  // the cycle from which its age counts, the capture cycle less the lag at capture
  tb_time_t newest_time[24];
  bit have_newest[24];
  longint age_origin[24];
  bit [23:0] dead;
  bit [23:0] readmit_pending;
  longint unsigned resume_cycle[24];
  longint unsigned death_cycle[24];
  int unsigned deaths;

  // Closes that the other reason could still have made
  int recent_watermark[$];
  int recent_depth[$];

  // Newest slice each link placed a hit or idle in, and the hits found older
  int placed_newest[24];
  int unsigned behind_newest[24];

  function new();
    foreach (placed_newest[l]) placed_newest[l] = -1;
  endfunction
endclass

class bw_ref_model;
  int unsigned generation;
  bw_run_info run;
  tb_hit_t hits[$];
  int slice_hits[int][$];
  int unsigned markers;

  // A hit whose slice closes by window depth, forced close or run stop within
  // this many cycles after the hit reaches the receiver may be placed or stale.
  // The same allowance covers a close whose reason, or a link whose liveness,
  // changes that close in the block. The specification gives 1,562 cycles.
  int unsigned depth_close_allowance_cycles = 1562;

  // Cycles from the cycle a slice may close to its close in the block: 11 from
  // the completing item, 11 more while every other link is served, and 3 after
  // a link turns dead, as the watermark timing table gives them.
  int unsigned tracker_latency_cycles = 25;
  longint unsigned link_timeout = 120_000;
  int unsigned silence_limit_cycles = 1024;

  // Cycles after overload during which items may still wait in the receivers,
  // as the specification gives them for admission control
  int unsigned admission_drain_cycles = 3100;
  longint unsigned admission_until;
  bit admission_seen;

  // A commit written and not yet read back
  bit commit_in_flight;
  tb_param_set_t commit_in_flight_set;
  bit [31:0] commit_in_flight_target;

  // A STOP written whose write has not returned
  bit stop_in_flight;

  // Latest cycle the environment stepped the model in
  longint unsigned cycle_seen;

  // Per-link timeouts since the last core reset
  int unsigned timeouts[24];
  longint unsigned last_word_cycle[24];
  bit [23:0] words_seen;

  // Links whose idles a full receiver buffer drops, as a test that keeps
  // count of the buffer's entries tells the model. Such an idle is counted in
  // OVERFLOWS and moves neither the link's time nor its age.
  bit [23:0] idles_dropped;

  // Links whose receiver has overflowed in this run. Such a link stays a
  // waiting link until an item arrives after its receiver has run empty, and
  // the model cannot tell when that is.
  bit [23:0] overflowed;

  // A core reset ends the run and every state behind it
  function void core_reset();
    generation++;
    run = null;
    slice_hits.delete();
    foreach (timeouts[l]) timeouts[l] = 0;
    words_seen = 0;
    idles_dropped = 0;
    overflowed = 0;
    link_timeout = 120_000;
  endfunction

  function void run_started(tb_time_t start_time, bit [31:0] first_id, tb_param_set_t set,
                            longint unsigned cycle);
    run = new();
    run.generation = generation;
    run.start_time = start_time;
    run.first_id = first_id;
    run.start_cycle = cycle;
    run.sets.push_back(set);
    run.first_index.push_back(0);
    run.epoch_start.push_back(start_time);
    run.oldest = 0;
    run.newest = -1;
    foreach (run.age_origin[l]) run.age_origin[l] = longint'(cycle);
    overflowed = 0;
    admission_seen = 0;
    fill_window();
    slice_hits.delete();
    judge_start_hits(cycle);
  endfunction

  // A hit presented from 1,562 cycles before the START write on may have
  // reached the window before or after the run started. One that was PRERUN
  // before it and lies in the run may therefore be placed or PRERUN.
  protected function void judge_start_hits(longint unsigned cycle);
    int first;
    first = hits.size();
    while (first > 0 && hits[first-1].generation == generation &&
           hits[first-1].commit_cycle + depth_close_allowance_cycles >= cycle)
      first--;
    for (int i = first; i < hits.size(); i++) begin
      int k;
      if (hits[i].slice_index != -1 || hits[i].tick_time < run.start_time) continue;
      take_item(hits[i].link, hits[i].tick_time, cycle);
      k = slice_of(hits[i].tick_time);
      if (k > run.newest || k < run.placed_newest[hits[i].link]) continue;
      hits[i].slice_index = k;
      hits[i].start_either = 1;
      note_placed(k, hits[i].link);
      slice_hits[k].push_back(i);
    end
  endfunction

  function void run_drained(longint unsigned cycle);
    if (run == null || run.drained) return;
    run.drained = 1;
    run.drained_cycle = cycle;
  endfunction

  // Overload may be set. While it is, and for a while after, items wait in the
  // receivers and the block sets the order between watermark and depth closes.
  function void note_admission(longint unsigned cycle);
    bit new_episode;
    if (run == null) return;
    new_episode = !admission_seen || cycle > admission_until;

    // The block closes later than the model, so recent closes may fall inside it
    if (new_episode) begin
      for (int k = run.oldest - 1; k >= 0; k--) begin
        if (!run.close_cycle.exists(k) ||
            run.close_cycle[k] + depth_close_allowance_cycles < cycle)
          break;
        run.admission_either[k] = 1;
      end
    end
    if (new_episode || cycle + admission_drain_cycles > admission_until)
      admission_until = cycle + admission_drain_cycles;
    admission_seen = 1;
  endfunction

  // The block closed slice k by a forced close, no later than the given cycle.
  // Slices before it that the model still holds open closed before it in the
  // block for a reason the model cannot know.
  function void admission_close(int k, longint unsigned cycle);
    if (run == null || k < 0) return;
    while (run.oldest < k && run.oldest <= run.newest) begin
      run.admission_either[run.oldest] = 1;
      close_oldest(CLOSE_WATERMARK, cycle);
    end
    if (run.oldest == k && k <= run.newest) close_oldest(CLOSE_FORCED, cycle);
    if (!run.close_cycle.exists(k)) return;
    run.close_reason[k] = CLOSE_FORCED;
    if (cycle < run.close_cycle[k]) run.close_cycle[k] = cycle;
  endfunction

  // Apply an accepted commit from its target slice on
  function void commit_accepted(bit [31:0] target, tb_param_set_t set);
    int index;
    int last;
    bit regrid;
    if (run == null) begin
      bw_report::error("model: commit accepted with no run");
      return;
    end
    index = int'(target - run.first_id);
    last  = run.sets.size() - 1;
    regrid = 0;

    // The model opens slices as soon as an item is sent, ahead of the block, so a
    // commit may land on a slice it has already opened. A set that keeps the
    // slice grid and the masks can be applied there after the fact. Any other
    // set moves the slices from the target on to its own grid, as long as no
    // record of them has been seen.
    if (index <= run.newest && (set.slice_ticks != run.sets[last].slice_ticks ||
                                set.window != run.sets[last].window ||
                                set.link_mask != run.sets[last].link_mask)) begin
      regrid = 1;
      for (int k = index; k <= run.newest; k++)
      if (run.seen.exists(k)) begin
        bw_report::error($sformatf("model: commit target slice %0d is already emitted", index));
        regrid = 0;
        break;
      end
    end
    if (index <= run.first_index[last])
      bw_report::error($sformatf("model: commit target slice %0d is not after the last", index));
    if (regrid) forget_from(index);
    run.epoch_start.push_back(
        run.epoch_start[last] + tb_time_t'(index - run.first_index[last]) *
                              run.sets[last].slice_ticks);
    run.sets.push_back(set);
    run.first_index.push_back(index);
    if (regrid) regrid_from(index);

    // Open at once what a deeper window for the next slice allows
    fill_window();
    if (regrid) reclose(cycle_seen);
  endfunction

  // Close again by window depth the moved slices that the links have passed,
  // then by watermark. The close cycle is that of the read-back, later than the
  // items that close them in the block.
  protected function void reclose(longint unsigned cycle);
    int from;
    string fault;
    from = run.oldest;
    for (int l = 0; l < 24; l++) begin
      if (!run.link_passed_any[l]) continue;
      while (beyond(run.oldest, run.newest, l, run.link_time[l])) close_oldest(CLOSE_DEPTH, cycle);
    end
    close_by_watermark(cycle);

    // Judge every close again by the close rules, and the slice left oldest too
    for (int k = from; k < run.oldest; k++) begin
      run.reclosed[k] = 1;
      fault = close_fault(k, run.close_reason[k], run.dead_at_close[k]);
      bw_report::check(fault == "", $sformatf("model: slice %0d closed again by %s, but %s",
                                              run.first_id + k, run.close_reason[k].name(),
                                              fault));
    end
    if (run.oldest <= run.newest) begin
      bit closable;
      closable = watermark_passed(run.oldest);
      for (int l = 0; l < 24; l++)
      if (run.link_passed_any[l] && beyond(run.oldest, run.newest, l, run.link_time[l]))
        closable = 1;
      bw_report::check(!closable, $sformatf(
                       "model: slice %0d left open after the commit, but the links close it",
                       run.first_id + run.oldest));
    end
    $display("model: %0d slices from %0d closed again, %0d by window depth", run.oldest - from,
             run.first_id + from, reclosed_by(from, CLOSE_DEPTH));
  endfunction

  protected function int unsigned reclosed_by(int from, bw_close_e reason);
    int unsigned count;
    for (int k = from; k < run.oldest; k++) if (run.close_reason[k] == reason) count++;
    return count;
  endfunction

  // Newest open slice while slice k is the oldest and the window is full
  function int full_window_newest(int k);
    int newest;
    newest = k;
    while (newest - k + 1 < int'(set_of(newest + 1).window)) newest++;
    return newest;
  endfunction

  // Tell why the links' times do not allow slice k to close for a reason, with
  // the given links dead at the close, or give an empty string where they do.
  // A watermark close needs a live link in the slice's mask and every live one
  // past its end. A window-depth close needs an item of some link beyond the
  // newest slice of a full window that holds slice k oldest. The masks are
  // left out of that rule, because a window that a commit made shallower can
  // still hold more slices, and the times only grow, so a close judged after
  // later items is judged no more strictly.
  function string close_fault(int k, bw_close_e reason, bit [23:0] dead);
    bit [23:0] live;
    int newest;
    case (reason)
      CLOSE_WATERMARK: begin
        live = set_of(k).link_mask & ~dead;
        if (live == 0) return "no link of its mask is live";
        for (int l = 0; l < 24; l++)
        if (live[l] && (!run.link_passed_any[l] || run.link_time[l] < slice_end(k)))
          return $sformatf("live link %0d has not passed its end %0h", l, slice_end(k));
        return "";
      end
      CLOSE_DEPTH: begin
        newest = full_window_newest(k);
        for (int l = 0; l < 24; l++)
        if (run.link_passed_any[l] && run.link_time[l] >= slice_end(newest)) return "";
        return $sformatf("no item lies beyond slice %0d at the front of the window",
                         run.first_id + newest);
      end
      default: return "only the watermark and window depth close a moved slice";
    endcase
  endfunction

  // State of the slices from a commit's target on, taken on the old grid and
  // moved to the new one. The model closed those slices as soon as an item
  // passed them, while the block, whose window lags, has not opened them yet.
  protected tb_time_t regrid_placed_start[24];
  protected bit regrid_placed[24];
  protected int regrid_hits[$];

  // Forget the opens and closes from slice index on, keeping the start of each
  // link's newest placed slice as a time
  protected function void forget_from(int index);
    int depth[$];
    int watermark[$];
    int keys[$];
    foreach (run.placed_newest[l]) begin
      regrid_placed[l] = run.placed_newest[l] >= index;
      if (regrid_placed[l]) regrid_placed_start[l] = slice_start(run.placed_newest[l]);
    end
    for (int k = index; k <= run.newest; k++) begin
      run.reclosed.delete(k);
      run.close_cycle.delete(k);
      run.close_reason.delete(k);
      run.closed_by_stop.delete(k);
      run.reason_either.delete(k);
      run.dead_at_close.delete(k);
      run.dead_either.delete(k);
      run.admission_either.delete(k);
    end
    foreach (slice_hits[k]) if (k >= index) keys.push_back(k);
    foreach (keys[i]) slice_hits.delete(keys[i]);
    foreach (run.recent_depth[i])
    if (run.recent_depth[i] < index) depth.push_back(run.recent_depth[i]);
    foreach (run.recent_watermark[i])
    if (run.recent_watermark[i] < index) watermark.push_back(run.recent_watermark[i]);
    run.recent_depth = depth;
    run.recent_watermark = watermark;
    regrid_hits.delete();
    foreach (hits[i])
    if (hits[i].generation == generation && hits[i].slice_index >= index) regrid_hits.push_back(i);
    if (run.oldest > index) run.oldest = index;
    run.newest = index - 1;
  endfunction

  // Place the forgotten hits and newest placed slices on the new grid
  protected function void regrid_from(int index);
    foreach (regrid_hits[j]) begin
      int i;
      i = regrid_hits[j];
      hits[i].slice_index = slice_of(hits[i].tick_time);
      slice_hits[hits[i].slice_index].push_back(i);
    end
    foreach (regrid_placed[l])
    if (regrid_placed[l]) run.placed_newest[l] = slice_of(regrid_placed_start[l]);
    $display("model: slices from %0d on moved to a grid of %0d ticks, %0d hits with them",
             run.first_id + index, set_of(index).slice_ticks, regrid_hits.size());
  endfunction

  // A COMMIT write arms its set in the block before the run control reads the
  // outcome, so the block may act on its mask from the write on
  function void commit_written(tb_param_set_t set, bit [31:0] target = 0);
    commit_in_flight = 1;
    commit_in_flight_set = set;
    commit_in_flight_target = target;
  endfunction

  // Tell whether a record of slice ID id must wait for the outcome of the
  // commit in flight, because that commit may move its slice to a new grid
  function bit waits_for_commit(bit [31:0] id);
    if (!commit_in_flight || run == null) return 0;
    return !tb_id_after(commit_in_flight_target, id);
  endfunction

  function void commit_settled();
    commit_in_flight = 0;
  endfunction

  // Masks of the sets armed for slices after the next one, known or in flight
  function bit [23:0] armed_masks();
    bit [23:0] masks;
    masks = commit_in_flight ? commit_in_flight_set.link_mask : 0;
    if (run == null) return masks;
    for (int e = epoch_of(run.newest + 1) + 1; e < run.sets.size(); e++)
      masks |= run.sets[e].link_mask;
    return masks;
  endfunction

  // Tell whether a commit to HOLD may be armed: one for a slice after the
  // model's next, or one written and not yet read back
  function bit hold_commit_armed();
    if (commit_in_flight && commit_in_flight_set.policy == 1'b0) return 1;
    if (run == null) return 0;
    for (int e = epoch_of(run.newest + 1) + 1; e < run.sets.size(); e++)
    if (run.sets[e].policy == 1'b0) return 1;
    return 0;
  endfunction

  // The block acts on STOP before its write returns, so the trailer of a slice
  // it closed by run stop can come first. That record stops the run here.
  function void stop_written();
    stop_in_flight = 1;
  endfunction

  function void stop_record_seen(bit [7:0] flags, longint unsigned cycle);
    if (stop_in_flight && flags[3]) run_stopped(cycle);
  endfunction

  function void stop_settled();
    stop_in_flight = 0;
  endfunction

  function void run_stopped(longint unsigned cycle);
    if (run == null || run.stopped) return;
    run.stopped = 1;
    run.stop_cycle = cycle;
    for (int k = run.oldest; k <= run.newest; k++) close_slice(k, CLOSE_STOP, cycle);
  endfunction

  // The block had opened only up to slice newest when the run stopped. Slices
  // the model opened beyond it never opened, and their hits, which waited
  // beyond the window, are stale.
  function void stopped_at_newest(int newest);
    if (run == null || !run.stopped || newest >= run.newest || newest < run.oldest - 1) return;
    for (int k = newest + 1; k <= run.newest; k++) begin
      if (slice_hits.exists(k))
        for (int j = 0; j < slice_hits[k].size(); j++) hits[slice_hits[k][j]].slice_index = -2;
      slice_hits.delete(k);
      run.close_cycle.delete(k);
      run.closed_by_stop.delete(k);
      run.close_reason.delete(k);
    end
    run.newest = newest;
  endfunction

  // Parameters of slice k
  function int epoch_of(int k);
    int epoch;
    epoch = 0;
    foreach (run.first_index[e]) if (k >= run.first_index[e]) epoch = e;
    return epoch;
  endfunction

  function tb_param_set_t set_of(int k);
    return run.sets[epoch_of(k)];
  endfunction

  function bit in_mask(int k, int unsigned link);
    tb_param_set_t set;
    set = set_of(k);
    return set.link_mask[link];
  endfunction

  function tb_time_t slice_start(int k);
    int epoch;
    epoch = epoch_of(k);
    return run.epoch_start[epoch] +
        tb_time_t'(k - run.first_index[epoch]) * run.sets[epoch].slice_ticks;
  endfunction

  function tb_time_t slice_end(int k);
    return slice_start(k + 1);
  endfunction

  function int slice_of(tb_time_t value);
    int epoch;
    epoch = 0;
    foreach (run.epoch_start[e]) if (value >= run.epoch_start[e]) epoch = e;
    return run.first_index[epoch] +
        int'((value - run.epoch_start[epoch]) / run.sets[epoch].slice_ticks);
  endfunction

  // Open slices while the window has room for the next one
  protected function void fill_window();
    tb_param_set_t next;
    next = set_of(run.newest + 1);
    while (run.newest - run.oldest + 1 < int'(next.window)) begin
      run.newest++;
      next = set_of(run.newest + 1);
    end
  endfunction

  // Tell whether an item waits beyond the window from oldest to newest, and so
  // moves it. Its link must be in the next slice's mask, in the mask its own
  // slice will open with (an armed commit's included) or in an open slice's
  // mask, which keeps a link that a commit removes moving the older slices.
  protected function bit beyond(int oldest, int newest, int unsigned link, tb_time_t value);
    if (value < slice_start(newest + 1)) return 0;
    if (in_mask(newest + 1, link) || in_mask(slice_of(value), link)) return 1;
    for (int k = oldest; k <= newest; k++) if (in_mask(k, link)) return 1;
    return 0;
  endfunction

  // Tell whether an item of slice k would be placed there now
  protected function bit placeable(int k, int unsigned link);
    return k >= run.oldest && k <= run.newest && in_mask(k, link) &&
        k >= run.placed_newest[link];
  endfunction

  // Note an item the block places, for the stale rule of later ones. A hit of a
  // slice truncated later counts too, because the model learns of a truncation
  // only from the record.
  protected function void note_placed(int k, int unsigned link);
    if (placeable(k, link)) run.placed_newest[link] = k;
  endfunction

  // Record a close with the links dead at that moment, then readmit
  protected function void close_slice(int k, bw_close_e reason, longint unsigned cycle);
    bit [23:0] mask;
    bit [23:0] either;
    longint unsigned previous;
    mask = set_of(k).link_mask;
    run.close_cycle[k] = cycle;
    run.close_reason[k] = reason;
    if (reason == CLOSE_STOP) run.closed_by_stop[k] = 1;
    run.dead_at_close[k] = run.dead & mask;

    // A link that resumed just after the previous close may be readmitted there
    // by the block, whose close comes later than the model's.
    either = 0;
    previous = run.close_cycle.exists(k - 1) ? run.close_cycle[k-1] : run.start_cycle;
    for (int l = 0; l < 24; l++)
    if (run.readmit_pending[l] && run.resume_cycle[l] < previous + depth_close_allowance_cycles)
      either[l] = 1;
    run.dead_either[k] = either & mask;
    if (admission_seen && cycle <= admission_until) run.admission_either[k] = 1;

    // Readmit links that received a word since they died
    for (int l = 0; l < 24; l++)
    if (run.readmit_pending[l] && run.resume_cycle[l] < cycle) begin
      run.dead[l] = 0;
      run.readmit_pending[l] = 0;
    end

    if (reason == CLOSE_WATERMARK) run.recent_watermark.push_back(k);
    if (reason == CLOSE_DEPTH) run.recent_depth.push_back(k);
  endfunction

  protected function void close_oldest(bw_close_e reason, longint unsigned cycle);
    close_slice(run.oldest, reason, cycle);
    run.oldest++;
    fill_window();
  endfunction

  // Every live link in the slice's mask has passed its end
  function bit watermark_passed(int k);
    bit [23:0] live;
    tb_time_t slice_end_time;
    live = set_of(k).link_mask & ~run.dead;
    if (live == 0) return 0;
    slice_end_time = slice_end(k);
    for (int l = 0; l < 24; l++)
    if (live[l] && (!run.link_passed_any[l] || run.link_time[l] < slice_end_time)) return 0;
    return 1;
  endfunction

  protected function void close_by_watermark(longint unsigned cycle);
    while (run.oldest <= run.newest && watermark_passed(run.oldest))
      close_oldest(CLOSE_WATERMARK, cycle);
  endfunction

  // A recent depth close the watermark would also have made in time
  protected function void review_depth_closes(longint unsigned cycle);
    while (run.recent_depth.size() != 0 &&
           run.close_cycle[run.recent_depth[0]] + depth_close_allowance_cycles < cycle)
      void'(run.recent_depth.pop_front());
    foreach (run.recent_depth[i])
    if (watermark_passed(run.recent_depth[i])) run.reason_either[run.recent_depth[i]] = 1;
  endfunction

  // A recent watermark close that this item could have made a depth close
  protected function void review_watermark_closes(int unsigned link, tb_time_t value,
                                                  longint unsigned cycle);
    while (run.recent_watermark.size() != 0 &&
           run.close_cycle[run.recent_watermark[0]] + depth_close_allowance_cycles < cycle)
      void'(run.recent_watermark.pop_front());
    foreach (run.recent_watermark[i]) begin
      int k;
      int newest;
      k = run.recent_watermark[i];
      newest = k + int'(set_of(k + 1).window) - 1;
      if (beyond(k, newest, link, value)) run.reason_either[k] = 1;
    end
  endfunction

  // Take one item: close by depth, move the link's time, close by watermark
  protected function void take_item(int unsigned link, tb_time_t value, longint unsigned cycle);
    if (run == null || run.stopped || value < run.start_time) return;
    review_watermark_closes(link, value, cycle);
    while (beyond(run.oldest, run.newest, link, value)) close_oldest(CLOSE_DEPTH, cycle);
    if (!run.link_passed_any[link] || value > run.link_time[link]) run.link_time[link] = value;
    run.link_passed_any[link] = 1;
    review_depth_closes(cycle);
    close_by_watermark(cycle);
  endfunction

  function void add_hit(int unsigned link, tb_time_t value, bit [18:0] payload,
                        longint unsigned cycle);
    tb_hit_t hit;
    hit.link = link;
    hit.tick_time = value;
    hit.payload = payload;
    hit.commit_cycle = cycle;
    hit.generation = generation;
    hit.found = 0;
    if (run == null || value < run.start_time) hit.slice_index = -1;
    else if (run.stopped) hit.slice_index = stopped_slice(value);
    else begin
      take_item(link, value, cycle);
      hit.slice_index = slice_of(value);
      if (hit.slice_index < run.placed_newest[link]) begin
        hit.slice_index = -2;
        run.behind_newest[link]++;
      end else begin
        check_not_stale(hit);
        note_placed(hit.slice_index, link);
      end
    end
    hits.push_back(hit);
    if (hit.slice_index >= 0) slice_hits[hit.slice_index].push_back(hits.size() - 1);
  endfunction

  // Keep a hit taken after STOP in its slice while the stop closes that slice, because the
  // block closes the open slices one at a time and places a hit that reaches one before its close
  protected function int stopped_slice(tb_time_t value);
    int k;
    k = slice_of(value);
    return run.closed_by_stop.exists(k) ? k : -2;
  endfunction

  function void add_marker(int unsigned link, tb_time_t value, longint unsigned cycle);
    markers++;
    take_item(link, value, cycle);
    if (run != null && !run.stopped && value >= run.start_time) note_placed(slice_of(value), link);
  endfunction

  // Under watermark closure a live link's hit can never find its slice closed,
  // because the link passed the slice's end only after it.
  protected function void check_not_stale(tb_hit_t hit);
    int k;
    k = hit.slice_index;
    if (!run.close_cycle.exists(k) || run.close_reason[k] != CLOSE_WATERMARK) return;
    if (!in_mask(k, hit.link) || run.dead_at_close[k][hit.link] || run.dead_either[k][hit.link])
      return;
    if (run.admission_either.exists(k)) return;
    bw_report::error($sformatf(
                     "model: link %0d hit at %0h is stale, slice %0d closed by watermark with the link live",
                     hit.link,
                     hit.tick_time,
                     run.first_id + k
                     ));
  endfunction

  // A PHY word reached a receiver
  function void link_word(int unsigned link, longint unsigned cycle);
    last_word_cycle[link] = cycle;
    words_seen[link] = 1;
    if (run == null || run.stopped || !run.dead[link] || run.readmit_pending[link]) return;
    run.readmit_pending[link] = 1;
    run.resume_cycle[link] = cycle;
  endfunction

  // A receiver took a good trailer or an idle it accepted as a time marker. Only a
  // time later than the newest of the run restarts the age, from the lag against
  // the local time the word was extended with.
  function void link_time_word(int unsigned link, tb_time_t value, tb_time_t local_time,
                               longint unsigned cycle);
    if (run == null || run.stopped) return;
    if (run.have_newest[link] && value <= run.newest_time[link]) return;
    run.newest_time[link] = value;
    run.have_newest[link] = 1;
    run.age_origin[link] = longint'(cycle);
    if (value < local_time) run.age_origin[link] -= 15 * longint'(local_time - value);
  endfunction

  // Cycles since a link's age started, and since its last word or the run start
  function longint link_age(int unsigned link, longint unsigned cycle);
    return longint'(cycle) - run.age_origin[link];
  endfunction

  function longint unsigned quiet_from(int unsigned link);
    if (words_seen[link] && last_word_cycle[link] > run.start_cycle) return last_word_cycle[link];
    return run.start_cycle;
  endfunction

  // First cycle at which a link meets both conditions of the dead-link rule, if
  // neither a later time nor a word comes first
  function longint unsigned dead_from(int unsigned link);
    longint by_age;
    longint by_silence;
    by_age = run.age_origin[link] + longint'(link_timeout);
    by_silence = longint'(quiet_from(link) + silence_limit_cycles);
    return (by_age > by_silence) ? by_age : by_silence;
  endfunction

  // Declare links dead once per cycle while the run is running
  function void step(longint unsigned cycle);
    bit died;
    cycle_seen = cycle;
    if (run == null || run.stopped) return;
    died = 0;
    for (int l = 0; l < 24; l++) begin
      if (run.dead[l] || cycle < dead_from(l)) continue;
      run.dead[l] = 1;
      run.readmit_pending[l] = 0;
      run.death_cycle[l] = cycle;
      run.deaths++;
      timeouts[l]++;
      died = 1;
      mark_recent_closes(l, cycle);
    end
    if (died) begin
      review_depth_closes(cycle);
      close_by_watermark(cycle);
    end
  endfunction

  // A link that died just after a close may have been dead at the block's close
  protected function void mark_recent_closes(int unsigned link, longint unsigned cycle);
    for (int k = run.oldest - 1; k >= 0; k--) begin
      if (!run.close_cycle.exists(k) || run.close_cycle[k] + depth_close_allowance_cycles < cycle)
        break;
      if (in_mask(k, link)) run.dead_either[k][link] = 1;
    end
  endfunction

  // Links dead at the model's close of slice k that resumed after its close of
  // slice k - 1 but before the block's, which can come as late as that record's
  // last beat. The block's close of k - 1 readmits them. The model makes a
  // catch-up of many depth closes in one cycle, where the block spreads them out.
  function bit [23:0] late_readmits(int k);
    bit [23:0] links;
    longint unsigned from_cycle;
    longint unsigned until_cycle;
    links = 0;
    if (k <= 0 || !run.close_cycle.exists(k - 1) || !run.dead_at_close.exists(k)) return 0;
    from_cycle = run.close_cycle[k-1];
    until_cycle = from_cycle + depth_close_allowance_cycles;
    if (run.record_last.exists(k - 1) && run.record_last[k-1] > until_cycle)
      until_cycle = run.record_last[k-1];
    for (int l = 0; l < 24; l++)
    if (run.dead_at_close[k][l] && run.resume_cycle[l] >= from_cycle &&
        run.resume_cycle[l] < until_cycle)
      links[l] = 1;
    return links;
  endfunction

  // Links whose death the block may place on the other side of its close of
  // slice k, which comes after the model's close and before the record's last
  // beat. A link that died after the model's close may already be dead then.
  // The block declares a link dead no earlier than the model does, and only
  // once none of its items has been left in its receiver buffer or at the
  // router's head for a few cycles. A link that the model found dead at its
  // close may still be live at the block's while an item of it at or after
  // the slice's start may not have left the receiver, or while items may
  // still drain from receivers that filled during a hold or overload.
  function bit [23:0] deferred_deaths(int k, longint unsigned record_last);
    bit [23:0] links;
    bit [23:0] mask;
    links = 0;
    if (!run.close_cycle.exists(k) || !run.dead_at_close.exists(k)) return 0;
    mask = set_of(k).link_mask;
    for (int l = 0; l < 24; l++) begin
      if (!mask[l] || run.death_cycle[l] == 0) continue;
      if (run.dead_at_close[k][l]) begin
        if (run.admission_either.exists(k) ||
            (run.link_passed_any[l] && run.link_time[l] >= slice_start(k)))
          links[l] = 1;
      end else if (run.death_cycle[l] > run.close_cycle[k] &&
                   run.death_cycle[l] <= record_last) begin
        links[l] = 1;
      end
    end
    return links;
  endfunction

  // Links dead now, as DEAD_LINKS must show them
  function bit [23:0] dead_links();
    if (run == null) return 0;
    return run.dead;
  endfunction

  // The same for one hit, which may also be PRERUN when it came around START
  function bit must_place_hit(tb_hit_t hit, int k, int link = -1);
    if (hit.start_either) return 0;
    return must_place(k, hit.commit_cycle, link);
  endfunction

  // Tell whether a hit of slice k must have been placed. Once the record has
  // shown a watermark close, every hit of a link live at that close must be.
  function bit must_place(int k, longint unsigned commit_cycle, int link = -1);
    if (!run.close_cycle.exists(k)) return 1;
    if (link >= 0 && run.record_reason.exists(k) && run.record_reason[k] == CLOSE_WATERMARK &&
        !run.record_dead[k][link])
      return 1;
    if (run.admission_either.exists(k)) return 0;
    return commit_cycle + depth_close_allowance_cycles < run.close_cycle[k];
  endfunction
endclass
