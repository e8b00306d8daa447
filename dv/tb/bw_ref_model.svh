// Reference model of slices and hit outcomes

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
  bit seen[int];
  bit truncated[int];
  int records;
endclass

class bw_ref_model;
  int unsigned generation;
  bw_run_info run;
  tb_hit_t hits[$];
  int slice_hits[int][$];
  int unsigned margin_cycles = 600;
  int unsigned markers;

  // A core reset ends the run and every state behind it
  function void core_reset();
    generation++;
    run = null;
    slice_hits.delete();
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
    fill_window();
    slice_hits.delete();
  endfunction

  // Apply an accepted commit from its target slice on
  function void commit_accepted(bit [31:0] target, tb_param_set_t set);
    int index;
    int last;
    if (run == null) begin
      bw_report::error("model: commit accepted with no run");
      return;
    end
    index = int'(target - run.first_id);
    last  = run.sets.size() - 1;

    // The model opens slices as soon as an item is sent, ahead of the block, so a
    // commit may land on a slice it has already opened. Only a set that keeps the
    // slice grid and the masks can be applied there after the fact.
    if (index <= run.newest && (set.slice_ticks != run.sets[last].slice_ticks ||
                                set.window != run.sets[last].window ||
                                set.link_mask != run.sets[last].link_mask))
      bw_report::error($sformatf("model: commit target slice %0d is already open", index));
    if (index <= run.first_index[last])
      bw_report::error($sformatf("model: commit target slice %0d is not after the last", index));
    run.epoch_start.push_back(
        run.epoch_start[last] + tb_time_t'(index - run.first_index[last]) *
                              run.sets[last].slice_ticks);
    run.sets.push_back(set);
    run.first_index.push_back(index);

    // Open at once what a deeper window for the next slice allows
    fill_window();
  endfunction

  function void run_stopped(longint unsigned cycle);
    if (run == null || run.stopped) return;
    run.stopped = 1;
    run.stop_cycle = cycle;
    for (int k = run.oldest; k <= run.newest; k++) begin
      run.close_cycle[k] = cycle;
      run.closed_by_stop[k] = 1;
    end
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

  protected function bit beyond_window(int unsigned link, tb_time_t value);
    return value >= slice_start(run.newest + 1) && in_mask(run.newest + 1, link);
  endfunction

  // Close the oldest slice while an item lies beyond a full window
  protected function void advance(int unsigned link, tb_time_t value, longint unsigned cycle);
    bit beyond;
    if (run == null || run.stopped || value < run.start_time) return;
    beyond = beyond_window(link, value);
    while (beyond) begin
      run.close_cycle[run.oldest] = cycle;
      run.oldest++;
      fill_window();
      beyond = beyond_window(link, value);
    end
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
    else if (run.stopped) hit.slice_index = -2;
    else begin
      advance(link, value, cycle);
      hit.slice_index = slice_of(value);
    end
    hits.push_back(hit);
    if (hit.slice_index >= 0) slice_hits[hit.slice_index].push_back(hits.size() - 1);
  endfunction

  function void add_marker(int unsigned link, tb_time_t value, longint unsigned cycle);
    markers++;
    advance(link, value, cycle);
  endfunction

  // Tell whether a hit of slice k must have been placed
  function bit must_place(int k, longint unsigned commit_cycle);
    if (!run.close_cycle.exists(k)) return 1;
    return commit_cycle + margin_cycles < run.close_cycle[k];
  endfunction
endclass
