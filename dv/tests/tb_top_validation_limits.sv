// Validation checks at their limits, for START and COMMIT

`timescale 1ps / 1ps

module tb_top_validation_limits;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0000_8000;
  localparam tb_time_t TrafficStart = 48'h0000_0004_0000;
  localparam int unsigned BufferPages = 8192;
  localparam int unsigned ReadyPages = 16;
  localparam int unsigned MaxSlots = 32;
  localparam int Unplanned = -1;
  localparam int unsigned DefaultAhead = 40;

  // One slice length for every value of B, from 5 down to 1
  localparam int unsigned BoundaryTicks[9] = '{16, 20, 26, 27, 39, 40, 79, 80, 4096};

  // Slice lengths of the set in force for the slot reserve
  localparam int unsigned ReserveTicks[9] = '{16, 26, 27, 39, 40, 64, 79, 80, 4096};

  // Reason codes from the formulas of the validation table
  class validation_rules;
    int unsigned trigger_latency = 2000;

    function int unsigned links(tb_param_set_t set);
      return $countones(set.link_mask);
    endfunction

    function int unsigned slice_pages(tb_param_set_t set);
      return links(set) * (set.slice_ticks / 16 + 1);
    endfunction

    // Count one, plus one for each whole multiple of the slice length up to 79 ticks
    function int unsigned boundaries(int unsigned ticks);
      int unsigned count;
      count = 1;
      if (ticks == 0) return count;
      for (int unsigned multiple = ticks; multiple <= 79; multiple += ticks) count++;
      return count;
    endfunction

    function int unsigned headroom(tb_param_set_t set);
      return links(set) * (14 + boundaries(set.slice_ticks)) + ReadyPages;
    endfunction

    function int unsigned held_slices(tb_param_set_t set);
      if (!set.mode || set.slice_ticks == 0) return 0;
      return (trigger_latency + set.trigger_before + set.trigger_after) / set.slice_ticks + 2;
    endfunction

    function int unsigned slots(tb_param_set_t set);
      return set.window + set.uplinks + held_slices(set);
    endfunction

    function int unsigned window_pages(tb_param_set_t set);
      return set.window * slice_pages(set);
    endfunction

    function int unsigned retained_pages(tb_param_set_t set);
      return window_pages(set) + held_slices(set) * slice_pages(set);
    endfunction

    function bit in_range(tb_param_set_t set);
      return set.slice_ticks >= 16 && set.slice_ticks <= 4096 && set.window >= 1 &&
          set.window <= 16 && set.link_mask != 0 && (set.uplinks == 2 || set.uplinks == 4) &&
          set.high <= BufferPages && set.low != 0;
    endfunction

    // Checks 1 to 5 and 9, which START and COMMIT both make
    function int unsigned set_reason(tb_param_set_t set);
      if (!in_range(set)) return 1;
      if (window_pages(set) + ReadyPages >= set.low) return 2;
      if (set.low >= set.high) return 3;
      if (set.high + headroom(set) > BufferPages) return 4;
      if (slots(set) > MaxSlots) return 5;
      if (set.mode && retained_pages(set) + ReadyPages >= set.low) return 9;
      return ReasonNone;
    endfunction

    function int unsigned slot_reserve(int unsigned ticks);
      return (80 + ticks - 1) / ticks + 1;
    endfunction

    // The target lies ahead slices after NEWEST_SLICE, so one at or before it has opened
    function int unsigned commit_reason(tb_param_set_t set, bit running, bit armed, int ahead,
                                        tb_param_set_t accepted);
      int unsigned reason;
      reason = set_reason(set);
      if (reason != 0) return reason;
      if (!running) return ReasonNotRunning;
      if (ahead >= 1 && ahead <= int'(slot_reserve(
              accepted.slice_ticks
          )) && (set.link_mask & ~accepted.link_mask) != 0)
        return ReasonTargetNear;
      if (ahead <= 0) return ReasonTargetOpened;
      if (armed) return ReasonArmed;
      return ReasonNone;
    endfunction
  endclass

  bw_tb_harness harness ();

  bw_trig_env env;
  validation_rules rules;

  // What the ports have shown so far
  bit commit_phase;
  bit running;
  bit armed;
  tb_param_set_t in_force;
  tb_param_set_t base;
  bit [31:0] first_id;
  int unsigned accepted_epoch;
  int unsigned case_count[2];
  int unsigned reason_count[2][16];

  function automatic bit [23:0] random_mask(int unsigned count);
    bit [23:0] mask;
    mask = 0;
    while ($countones(mask) < count) mask[$urandom_range(23, 0)] = 1'b1;
    return mask;
  endfunction

  function automatic bit [23:0] drop_link(bit [23:0] mask);
    int unsigned link;
    do link = $urandom_range(23, 0); while (!mask[link]);
    mask[link] = 1'b0;
    return mask;
  endfunction

  // LOW must lie above this, and HIGH at or below the other
  function automatic int unsigned low_floor(tb_param_set_t set);
    return (set.mode ? rules.retained_pages(set) : rules.window_pages(set)) + ReadyPages + 1;
  endfunction

  function automatic int unsigned high_ceiling(tb_param_set_t set);
    return BufferPages - rules.headroom(set);
  endfunction

  // Place LOW and HIGH inside the gap that checks 2, 3, 4 and 9 leave
  function automatic tb_param_set_t roomy(tb_param_set_t set);
    int unsigned gap;
    if (low_floor(set) >= high_ceiling(set)) begin
      bw_report::error($sformatf(
                       "no thresholds fit %0d ticks, window %0d, %0d links, mode %0d",
                       set.slice_ticks,
                       set.window,
                       rules.links(
                           set
                       ),
                       set.mode
                       ));
      return set;
    end
    gap = high_ceiling(set) - low_floor(set);
    set.low = low_floor(set) + tb_range(0, gap / 3);
    set.high = high_ceiling(set) - tb_range(0, gap / 3);
    return set;
  endfunction

  // Shrink the window, unless it is kept, and then the mask until thresholds fit
  function automatic tb_param_set_t fit(tb_param_set_t set, bit keep_window = 0);
    while (!keep_window && low_floor(set) + 8 > high_ceiling(set) && set.window > 1) set.window--;
    while (low_floor(
        set
    ) + 8 > high_ceiling(
        set
    ) && $countones(
        set.link_mask
    ) > 1)
    set.link_mask = drop_link(set.link_mask);
    return roomy(set);
  endfunction

  function automatic tb_param_set_t shaped(int unsigned ticks, int unsigned window,
                                           int unsigned count, int unsigned uplinks = 4);
    tb_param_set_t set;
    set = tb_default_set();
    set.slice_ticks = ticks;
    set.window = window;
    set.link_mask = random_mask(count);
    set.uplinks = uplinks;
    set.policy = 1'($urandom);
    return roomy(set);
  endfunction

  // Split a span of ticks between before and after
  function automatic tb_param_set_t triggered(tb_param_set_t set, int unsigned span);
    set.mode = 1'b1;
    set.trigger_before = tb_range(span > 1023 ? span - 1023 : 0, span < 1023 ? span : 1023);
    set.trigger_after = span - set.trigger_before;
    return set;
  endfunction

  // Slice length at which the latency plus a span of 1 to 2,045 ticks makes the given multiple
  function automatic int unsigned multiple_ticks(int unsigned multiple, bit largest);
    int unsigned lowest;
    int unsigned highest;
    lowest  = (rules.trigger_latency + multiple) / multiple;
    highest = (rules.trigger_latency + 2045) / multiple;
    if (lowest < 16) lowest = 16;
    if (highest > 4096) highest = 4096;
    return largest ? highest : tb_range(lowest, highest);
  endfunction

  // Shortest slice length whose held slices leave the slots within the limit
  function automatic int unsigned fitting_ticks(tb_param_set_t set);
    int unsigned spare;
    int unsigned ticks;
    spare = MaxSlots - set.window - set.uplinks - 2;
    ticks = (rules.trigger_latency + set.trigger_before + set.trigger_after) / (spare + 1) + 1;
    return ticks < 16 ? 16 : ticks;
  endfunction

  // Triggered set at 33 slots when the span is exact, with thresholds that let it pass below
  function automatic tb_param_set_t slot_set(int unsigned window, int unsigned uplinks,
                                             int unsigned count, bit largest,
                                             output int unsigned span);
    tb_param_set_t set;
    int unsigned   multiple;
    multiple = MaxSlots + 1 - window - uplinks - 2;
    set = tb_default_set();
    set.window = window;
    set.uplinks = uplinks;
    set.link_mask = random_mask(count);
    set.slice_ticks = multiple_ticks(multiple, largest);
    span = multiple * set.slice_ticks - rules.trigger_latency;
    set = triggered(set, span);
    return fit(set, 1);
  endfunction

  // Triggered set within the slots, LOW at the retained pages plus 16 plus offset
  function automatic tb_param_set_t retained_set(int unsigned window, int unsigned uplinks,
                                                 int unsigned count, int unsigned span, int offset);
    tb_param_set_t set;
    set = tb_default_set();
    set.window = window;
    set.uplinks = uplinks;
    set.link_mask = random_mask(count);
    set = triggered(set, span);
    set.slice_ticks = fitting_ticks(set);
    set = fit(set, 1);
    set.high = high_ceiling(set);
    set.low = int'(rules.retained_pages(set) + ReadyPages) + offset;
    return set;
  endfunction

  function automatic int unsigned random_ticks();
    case ($urandom_range(
        2, 0
    ))
      0: return BoundaryTicks[$urandom_range(8, 0)];
      1: return tb_range(16, 160);
      default: return tb_range(16, 4096);
    endcase
  endfunction

  // Random set with one value at or next to one limit
  function automatic tb_param_set_t near_limit(output string label);
    tb_param_set_t set;
    int unsigned check;
    int unsigned field;
    int unsigned span;
    int offset;
    int unsigned checks[6] = '{1, 2, 3, 4, 5, 9};
    check = checks[$urandom_range(5, 0)];
    offset = int'($urandom_range(2, 0)) - 1;
    set = tb_default_set();
    set.slice_ticks = random_ticks();
    set.window = tb_range(1, 16);
    set.link_mask = random_mask(tb_range(1, 24));
    set.uplinks = tb_chance(0.5) ? 2 : 4;
    set.policy = 1'($urandom);
    if (check == 9 || tb_chance(0.25)) begin
      set = triggered(set, tb_range(0, 2046));
      if (set.slice_ticks < fitting_ticks(set)) set.slice_ticks = fitting_ticks(set);
    end
    set = fit(set);
    label =
        $sformatf("random %0d-tick set near code %0d, offset %0d", set.slice_ticks, check, offset);
    case (check)
      1: begin
        field = $urandom_range(5, 0);
        case (field)
          0: begin
            set.slice_ticks = tb_chance(0.5) ? 16 + offset : 4096 + offset;
            if (rules.in_range(set)) set = fit(set);
          end
          1: begin
            set.window = tb_chance(0.5) ? 1 + offset : 16 + offset;
            if (rules.in_range(set)) set = fit(set, 1);
          end
          2: set.link_mask = tb_chance(0.5) ? 24'h0 : random_mask(1);
          3: set.uplinks = tb_range(0, 7);
          4: set.high = BufferPages + offset;
          default: set.low = offset + 1;
        endcase
        label = $sformatf("%s, field %0d", label, field);
      end
      2: set.low = int'(rules.window_pages(set) + ReadyPages) + offset;
      3: set.high = int'(set.low) + offset;
      4: set.high = int'(high_ceiling(set)) + offset;
      5: begin
        set   = slot_set(tb_range(1, 16), tb_chance(0.5) ? 2 : 4, tb_range(1, 24), 0, span);
        set   = triggered(set, int'(span) + offset);
        label = $sformatf("random %0d-tick set near code 5, offset %0d", set.slice_ticks, offset);
      end
      default: begin
        set = retained_set(tb_range(1, 16), tb_chance(0.5) ? 2 : 4, tb_range(1, 24),
                           tb_range(0, 2046), offset);
        label = $sformatf("random %0d-tick set near code 9, offset %0d", set.slice_ticks, offset);
      end
    endcase
    return set;
  endfunction

  // Check COMMIT_STATUS and the interrupt cause after an outcome
  task automatic check_outcome(string label, int unsigned expected);
    bit [31:0] value;
    env.rc.read(RegCommitStatus, value);
    bw_report::check(value[1] && !value[0], $sformatf(
                     "%s: COMMIT_STATUS %08h is not done", label, value));
    bw_report::check(
        value[2] == (expected == 0), $sformatf(
        "%s: COMMIT_STATUS %08h, expected %s", label, value, expected == 0 ? "accepted" : "refused"
        ));
    if (expected != 0)
      bw_report::check(value[7:4] == expected, $sformatf(
                       "%s: COMMIT_STATUS reason %0d (%s), expected %0d (%s)",
                       label,
                       value[7:4],
                       tb_reason_name(
                           value[7:4]
                       ),
                       expected,
                       tb_reason_name(
                           expected
                       )
                       ));
    bw_report::check(
        value[31:16] == accepted_epoch, $sformatf(
        "%s: COMMIT_STATUS epoch %0d, expected %0d", label, value[31:16], accepted_epoch));
    env.rc.read(RegIrqStatus, value);
    bw_report::check(
        value[1:0] == (expected == 0 ? 2'b01 : 2'b10), $sformatf(
        "%s: IRQ_STATUS %08h, expected cause %0d alone", label, value, expected == 0 ? 0 : 1));
  endtask

  // Compare the computed reason with the one a case was built for
  function automatic void check_intent(string label, int unsigned expected, int intended);
    if (intended != Unplanned && expected != intended)
      bw_report::error(
          $sformatf(
          "%s: the rules give code %0d, the case was built for %0d", label, expected, intended));
  endfunction

  // Start a run and stop it again when accepted
  task automatic start_case(string label, tb_param_set_t set, int intended);
    bit accepted;
    int unsigned reason;
    int unsigned expected;
    bit [31:0] value;
    expected = rules.set_reason(set);
    check_intent(label, expected, intended);
    label = {"START with ", label};
    $display("[%0d] %s: expecting %s", env.clock.cycle, label, tb_reason_name(expected));
    env.rc.write(RegIrqStatus, 32'h7FF);
    env.rc.stage_set(set);
    env.rc.run_start(Start, first_id, accepted, reason);
    bw_report::check(accepted == (expected == 0) && (accepted || reason == expected), $sformatf(
                     "%s: accepted %0d reason %0d, expected %0d", label, accepted, reason, expected
                     ));
    if (accepted) accepted_epoch = 0;
    check_outcome(label, expected);
    case_count[0]++;
    reason_count[0][accepted?0 : reason]++;

    // Check that the run started with a full window, or that none did
    env.wait_cycles(100);
    env.rc.read(RegStatus, value);
    bw_report::check(value[0] == accepted, $sformatf(
                     "%s: STATUS %08h shows running %0d", label, value, value[0]));
    if (!accepted) return;
    bw_report::check(
        value[12:8] == set.window && !value[3], $sformatf(
        "%s: STATUS %08h, expected %0d open slices and nothing armed", label, value, set.window));
    env.rc.read(RegNewestSlice, value);
    bw_report::check(value == first_id + set.window - 1, $sformatf(
                     "%s: NEWEST_SLICE %08h, expected %08h", label, value, first_id + set.window - 1
                     ));
    env.stop_at_block_newest();
    env.rc.wait_drained();
  endtask

  // Start the run that the commits are made against
  task automatic restart(tb_param_set_t set);
    bit accepted;
    int unsigned reason;
    bit [31:0] value;
    if (running) begin
      env.stop_at_block_newest();
      env.rc.wait_drained();
    end
    env.rc.stage_set(set);
    env.rc.run_start(Start, first_id, accepted, reason);
    bw_report::check(accepted, $sformatf("base run refused with reason %0d", reason));
    env.wait_cycles(100);
    env.rc.read(RegStatus, value);
    bw_report::check(value[0] && !value[3] && value[12:8] == set.window, $sformatf(
                     "STATUS %08h after the base run started", value));
    running = accepted;
    armed = 0;
    in_force = set;
    accepted_epoch = 0;
  endtask

  // Commit ahead slices after NEWEST_SLICE, and start afresh after an acceptance
  task automatic commit_case(string label, tb_param_set_t set, int intended, int ahead,
                             bit keep_armed);
    bit accepted;
    int unsigned reason;
    int unsigned expected;
    bit [31:0] newest;
    bit [31:0] value;
    bit may_open;
    env.rc.read(RegNewestSlice, newest);
    expected = rules.commit_reason(set, running, armed, ahead, in_force);
    check_intent(label, expected, intended);
    label = $sformatf("COMMIT %0d ahead with %s", ahead, label);
    $display("[%0d] %s: expecting %s", env.clock.cycle, label, tb_reason_name(expected));
    env.rc.write(RegIrqStatus, 32'h7FF);
    env.rc.stage_set(set);
    env.rc.commit_at_slice(newest + 32'(ahead), accepted, reason);
    bw_report::check(accepted == (expected == 0) && (accepted || reason == expected), $sformatf(
                     "%s: accepted %0d reason %0d, expected %0d", label, accepted, reason, expected
                     ));
    if (accepted) accepted_epoch++;
    check_outcome(label, expected);
    case_count[1]++;
    reason_count[1][accepted?0 : reason]++;

    // Check that the window stood still and that an accepted set is armed. A deeper
    // window for the next slice lets that slice open at once, so then neither holds.
    may_open = accepted && ahead == 1 && set.window > in_force.window;
    env.rc.read(RegNewestSlice, value);
    bw_report::check(value == newest || may_open, $sformatf(
                     "%s: NEWEST_SLICE moved from %08h to %08h", label, newest, value));
    env.rc.read(RegStatus, value);
    bw_report::check(value[0] == running && (value[3] == (armed || accepted) || may_open),
                     $sformatf(
                     "%s: STATUS %08h, expected running %0d and armed %0d",
                     label,
                     value,
                     running,
                     armed || accepted
                     ));
    if (accepted) armed = 1;
    if (accepted && !keep_armed) restart(in_force);
  endtask

  task automatic run_case(string label, tb_param_set_t set, int intended, int ahead = DefaultAhead,
                          bit keep_armed = 0);
    if (commit_phase) commit_case(label, set, intended, ahead, keep_armed);
    else start_case(label, set, intended);
  endtask

  // Try code 1 at each limit and one past it
  task automatic range_cases();
    tb_param_set_t good;
    tb_param_set_t set;
    good = shaped(64, 2, 1, 4);
    $display("[%0d] %s: range limits", env.clock.cycle, env.name);
    set = good;
    set.slice_ticks = 15;
    run_case("15-tick slices", set, 1);
    set.slice_ticks = 16;
    run_case("16-tick slices", roomy(set), 0);
    set.slice_ticks = 4096;
    run_case("4096-tick slices", roomy(set), 0);
    set.slice_ticks = 4097;
    run_case("4097-tick slices", set, 1);
    set = good;
    set.window = 0;
    run_case("window 0", set, 1);
    set.window = 1;
    run_case("window 1", roomy(set), 0);
    set.window = 16;
    run_case("window 16", roomy(set), 0);
    set.window = 17;
    run_case("window 17", set, 1);
    set = good;
    set.link_mask = 24'h0;
    run_case("an empty mask", set, 1);
    set.link_mask = random_mask(1);
    run_case("one link", roomy(set), 0);
    set.link_mask = 24'hFF_FFFF;
    run_case("24 links", roomy(set), 0);
    for (int unsigned uplinks = 1; uplinks <= 5; uplinks++) begin
      set = good;
      set.uplinks = uplinks;
      run_case($sformatf("%0d uplinks", uplinks), set, (uplinks == 2 || uplinks == 4) ? 0 : 1);
    end
    set = good;
    set.high = 8192;
    run_case("HIGH 8192", set, 4);
    set.high = 8193;
    run_case("HIGH 8193", set, 1);
    set = good;
    set.low = 0;
    run_case("LOW 0", set, 1);
    set.low = 1;
    run_case("LOW 1", set, 2);
  endtask

  // Try codes 2, 3 and 4 at their limits
  task automatic threshold_cases();
    tb_param_set_t set;
    int unsigned   shapes[4][3] = '{'{256, 8, 24}, '{4096, 1, 24}, '{4096, 16, 1}, '{16, 1, 1}};
    $display("[%0d] %s: window pages, LOW against HIGH and headroom", env.clock.cycle, env.name);

    // Put LOW at the window pages plus 16 and one above
    foreach (shapes[i]) begin
      set = shaped(shapes[i][0], shapes[i][1], shapes[i][2]);
      set.low = rules.window_pages(set) + ReadyPages;
      run_case($sformatf(
               "%0d x %0d-tick slices on %0d links, LOW %0d",
               shapes[i][1],
               shapes[i][0],
               shapes[i][2],
               set.low
               ), set, 2);
      set.low++;
      run_case($sformatf(
               "%0d x %0d-tick slices on %0d links, LOW %0d",
               shapes[i][1],
               shapes[i][0],
               shapes[i][2],
               set.low
               ), set, 0);
    end

    // Put LOW at HIGH and one below
    set = shaped(64, 4, 1);
    set.high = 5000;
    set.low = 5000;
    run_case("LOW and HIGH 5000", set, 3);
    set.low = 4999;
    run_case("LOW 4999 and HIGH 5000", set, 0);
    set = shaped(80, 2, 24);
    set.high = high_ceiling(set);
    set.low = set.high;
    run_case($sformatf("LOW and HIGH %0d at the headroom", set.high), set, 3);
    set.low = set.high - 1;
    run_case($sformatf("LOW %0d below HIGH at the headroom", set.low), set, 0);
    set = shaped(128, 3, 7);
    set.low = low_floor(set);
    set.high = set.low;
    run_case($sformatf("LOW and HIGH %0d above the window pages", set.low), set, 3);
    set.high = set.low + 1;
    run_case($sformatf("LOW %0d and HIGH %0d above the window pages", set.low, set.high), set, 0);

    // Try the largest HIGH that passes and one above, for every value of B
    foreach (BoundaryTicks[i]) begin
      for (int j = 0; j < 2; j++) begin
        int unsigned count;
        count = j == 0 ? 24 : 1;
        set = shaped(BoundaryTicks[i], 1, count, tb_chance(0.5) ? 2 : 4);
        set.high = high_ceiling(set);
        run_case($sformatf(
                 "%0d-tick slices, B %0d, %0d links, HIGH %0d",
                 set.slice_ticks,
                 rules.boundaries(
                     set.slice_ticks
                 ),
                 count,
                 set.high
                 ), set, 0);
        set.high++;
        run_case($sformatf(
                 "%0d-tick slices, B %0d, %0d links, HIGH %0d",
                 set.slice_ticks,
                 rules.boundaries(
                     set.slice_ticks
                 ),
                 count,
                 set.high
                 ), set, 4);
      end
    end
  endtask

  // Try codes 5 and 9 at their limits
  task automatic slot_cases();
    tb_param_set_t set;
    int unsigned   span;
    int unsigned   shapes[4][3] = '{'{1, 2, 1}, '{16, 4, 1}, '{8, 2, 3}, '{5, 4, 24}};
    $display("[%0d] %s: slots and retained pages at %0d ticks of trigger latency", env.clock.cycle,
             env.name, rules.trigger_latency);

    // Stay at 20 slots and below in streaming mode, because the window and uplink ranges
    // end there and a larger sum is refused by range
    set = shaped(64, 16, 1, 4);
    run_case("window 16 and 4 uplinks in streaming mode", set, 0);
    set = shaped(64, 16, 1, 2);
    run_case("window 16 and 2 uplinks in streaming mode", set, 0);
    set.window  = 28;
    set.uplinks = 4;
    run_case("window 28 and 4 uplinks in streaming mode", set, 1);
    set.window = 29;
    run_case("window 29 and 4 uplinks in streaming mode", set, 1);

    // Put latency plus before plus after one below, at and one above a multiple of L
    foreach (shapes[i]) begin
      for (int largest = 0; largest < 2; largest++) begin
        string shape;
        set = slot_set(shapes[i][0], shapes[i][1], shapes[i][2], largest[0], span);
        shape = $sformatf(
            "triggered %0d-tick slices, window %0d, %0d uplinks, %0d links",
            set.slice_ticks,
            set.window,
            set.uplinks,
            rules.links(
                set
            )
        );
        run_case($sformatf("%s, span %0d", shape, span - 1), triggered(set, span - 1), 0);
        run_case($sformatf("%s, span %0d", shape, span), triggered(set, span), 5);
        run_case($sformatf("%s, span %0d", shape, span + 1), triggered(set, span + 1), 5);
      end
    end

    // Put LOW at the retained pages plus 16 and one above
    set = retained_set(1, 2, 24, 64, 0);
    run_case($sformatf("triggered %0d-tick slices on 24 links, LOW %0d", set.slice_ticks, set.low),
             set, 9);
    set.low++;
    run_case($sformatf("triggered %0d-tick slices on 24 links, LOW %0d", set.slice_ticks, set.low),
             set, 0);
    set = retained_set(8, 4, 1, tb_range(0, 2046), 0);
    run_case($sformatf("triggered %0d-tick slices on one link, LOW %0d", set.slice_ticks, set.low),
             set, 9);
    set.low++;
    run_case($sformatf("triggered %0d-tick slices on one link, LOW %0d", set.slice_ticks, set.low),
             set, 0);
    set = retained_set(16, 4, 6, 0, 0);
    run_case($sformatf("triggered %0d-tick slices at window 16, LOW %0d", set.slice_ticks, set.low),
             set, 9);
    set.low++;
    run_case($sformatf("triggered %0d-tick slices at window 16, LOW %0d", set.slice_ticks, set.low),
             set, 0);
  endtask

  // Fail two checks together, where the first in table order wins
  task automatic order_cases();
    tb_param_set_t set;
    int unsigned   span;
    $display("[%0d] %s: two checks failing together", env.clock.cycle, env.name);
    set = shaped(4097, 2, 1);
    set.low = 1;
    run_case("4097-tick slices and LOW 1", set, 1);
    set = shaped(64, 17, 24);
    set = triggered(set, 2046);
    run_case("a triggered window of 17", set, 1);
    set = shaped(256, 4, 24);
    set.low = rules.window_pages(set) + ReadyPages;
    set.high = set.low;
    run_case("LOW at the window pages and at HIGH", set, 2);
    set.high = set.low - 1;
    run_case("LOW at the window pages and above HIGH", set, 2);
    set = shaped(40, 2, 24);
    set.low = 8192;
    set.high = 8192;
    run_case("LOW and HIGH 8192", set, 3);
    set = slot_set(4, 4, 1, 0, span);
    set.high = high_ceiling(set) + 1;
    run_case("33 slots and HIGH above the headroom", set, 4);
    set = slot_set(2, 2, 2, 0, span);
    set.low = rules.retained_pages(set) + ReadyPages;
    run_case("33 slots and LOW at the retained pages", set, 5);
    set = retained_set(2, 4, 12, 100, 0);
    set.low = rules.window_pages(set) + ReadyPages;
    run_case("triggered, LOW at the window pages", set, 2);
    set = retained_set(2, 4, 12, 100, 0);
    set.high = set.low;
    run_case("triggered, LOW at the retained pages and at HIGH", set, 3);
  endtask

  // Try random sets next to each limit
  task automatic random_cases(int unsigned count);
    tb_param_set_t set;
    string label;
    $display("[%0d] %s: %0d random sets near the limits", env.clock.cycle, env.name, count);
    repeat (count) begin
      int ahead;
      set   = near_limit(label);
      ahead = int'(tb_range(1, 40));
      if (commit_phase && tb_chance(0.1)) ahead = -int'(tb_range(0, in_force.window - 1));
      run_case(label, set, Unplanned, ahead);
    end
  endtask

  // Commits with no run, against an open target and while another is armed
  task automatic commit_state_cases();
    tb_param_set_t good;
    tb_param_set_t set;
    $display("[%0d] %s: commit states", env.clock.cycle, env.name);
    good = shaped(64, 4, 24);
    restart(good);
    run_case("the newest slice open", good, ReasonTargetOpened, 0);
    run_case("the oldest slice open", good, ReasonTargetOpened, 1 - int'(good.window));
    set = good;
    set.high = high_ceiling(set) + 1;
    run_case("the newest slice open and HIGH above the headroom", set, 4, 0);
    set = retained_set(2, 4, 12, 100, 0);
    run_case("the newest slice open and LOW at the retained pages", set, 9, 0);
    run_case("a target one slice ahead", shaped(64, 4, 24), 0, 1);

    // Keep one commit armed far ahead while others arrive
    run_case("a set to keep armed", shaped(256, 4, 24), 0, 1000, 1);
    run_case("a good set while armed", shaped(64, 8, 24), ReasonArmed, 20);
    set = good;
    set.slice_ticks = 4097;
    run_case("4097-tick slices while armed", set, 1, 20);
    set = retained_set(2, 4, 12, 100, 0);
    run_case("LOW at the retained pages while armed", set, 9, 20);
    set.low++;
    run_case("LOW above the retained pages while armed", set, ReasonArmed, 20);
    run_case("the newest slice open while armed", good, ReasonTargetOpened, 0);
    restart(good);
  endtask

  // Code 11 at the slot reserve of the set in force, and the codes around it
  task automatic reserve_cases();
    tb_param_set_t held;
    tb_param_set_t added;
    tb_param_set_t set;
    int unsigned   reserve;
    int unsigned   span;
    $display("[%0d] %s: slot reserve for an added link", env.clock.cycle, env.name);
    foreach (ReserveTicks[i]) begin
      held = shaped(ReserveTicks[i], 1, 24);
      held.link_mask = drop_link(held.link_mask);
      held = roomy(held);
      restart(held);
      reserve = rules.slot_reserve(held.slice_ticks);
      added   = shaped(tb_range(16, 256), tb_range(1, 4), 24);
      if (i == 0) run_case("a link added one slice ahead", added, ReasonTargetNear, 1);
      run_case($sformatf("a link added at the reserve of %0d ticks", held.slice_ticks), added,
               ReasonTargetNear, reserve);
      run_case($sformatf("a link added past the reserve of %0d ticks", held.slice_ticks), added, 0,
               reserve + 1);
    end

    // Check the codes that come before and after code 11
    held = shaped(64, 2, 24);
    held.link_mask = drop_link(held.link_mask);
    held = roomy(held);
    restart(held);
    reserve = rules.slot_reserve(held.slice_ticks);
    added   = shaped(64, 2, 24);
    run_case("a link added with the newest slice open", added, ReasonTargetOpened, 0);
    set = added;
    set.low = rules.window_pages(set) + ReadyPages;
    run_case("a link added near, LOW at the window pages", set, 2, 1);
    set = slot_set(4, 2, 1, 0, span);
    set.link_mask = 24'hFF_FFFF;
    set.low = rules.window_pages(set) + ReadyPages + 1;
    set.high = high_ceiling(set);
    run_case("a link added near, 33 slots", set, 5, reserve);
    set = retained_set(2, 2, 24, 0, 0);
    set.link_mask = 24'hFF_FFFF;
    set.low = rules.retained_pages(set) + ReadyPages;
    run_case("a link added near, LOW at the retained pages", set, 9, reserve);
    set = held;
    run_case("the same mask one slice ahead", set, 0, 1);
    set.link_mask = drop_link(set.link_mask);
    set = roomy(set);
    run_case("a smaller mask one slice ahead", set, 0, 1);
  endtask

  // Let accepted sets at their limits take effect under traffic
  task automatic applied_cases();
    tb_param_set_t set;
    bit [31:0] newest;
    bit accepted;
    int unsigned reason;
    $display("[%0d] %s: sets at their limits taking effect", env.clock.cycle, env.name);
    if (running) begin
      env.stop_at_block_newest();
      env.rc.wait_drained();
      running = 0;
    end
    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 4;
    env.set_traffic(24'h00_00F0, 10.0, 1.0, 20.0, 1.0);
    env.start_run(set, TrafficStart, first_id);
    env.wait_ticks(6 * 64);

    // Commit the largest HIGH, LOW just above the window and two uplinks
    set.uplinks = 2;
    set.high = high_ceiling(set);
    set.low = low_floor(set);
    check_intent("HIGH at the headroom", rules.set_reason(set), 0);
    env.rc.stage_set(set);
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + 8, accepted, reason);
    bw_report::check(accepted, $sformatf(
                     "HIGH %0d and LOW %0d: refused with reason %0d", set.high, set.low, reason));
    env.rc.wait_epoch(1);
    env.wait_ticks(6 * 64);

    // Commit the deepest window with four uplinks
    set.uplinks = 4;
    set.window = 16;
    set.low = low_floor(set);
    check_intent("window 16", rules.set_reason(set), 0);
    env.rc.stage_set(set);
    env.rc.read(RegNewestSlice, newest);
    env.rc.commit_at_slice(newest + 8, accepted, reason);
    bw_report::check(accepted, $sformatf(
                     "window 16 and LOW %0d: refused with reason %0d", set.low, reason));
    env.rc.wait_epoch(2);
    env.wait_ticks(20 * 64);
    env.stop_and_check_events();
  endtask

  initial begin
    bit refused;
    int unsigned seed;
    int unsigned random_count;

    env = new("tb_top_validation_limits", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 4_000_000;
    rules = new();
    env.start();

    // Draw the latency and the first slice ID from the seed
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rules.trigger_latency = seed == 1 ? 2000 : tb_range(0, 4000);
    first_id = seed == 2 ? 32'hFFFF_FFF8 : $urandom;
    random_count = 40;
    env.set_trigger_latency(rules.trigger_latency, refused);
    bw_report::check(!refused, "TRIGGER_LATENCY refused with no run");
    $display("[%0d] %s: seed %0d, latency %0d ticks, first slice %08h", env.clock.cycle, env.name,
             seed, rules.trigger_latency, first_id);

    // Validate every limit at START
    range_cases();
    threshold_cases();
    slot_cases();
    order_cases();
    random_cases(random_count);
    $display("[%0d] %s: %0d START cases done", env.clock.cycle, env.name, case_count[0]);

    // Validate them again at COMMIT, first with no run
    commit_phase = 1;
    run_case("a good set and no run", shaped(64, 4, 24), ReasonNotRunning);
    run_case("15-tick slices and no run", shaped(15, 1, 1), 1);
    run_case("LOW at the retained pages and no run", retained_set(2, 4, 3, 10, 0), 9);
    base = shaped(64, 4, 24);
    restart(base);
    range_cases();
    threshold_cases();
    slot_cases();
    order_cases();
    random_cases(random_count);
    commit_state_cases();
    reserve_cases();
    $display("[%0d] %s: %0d COMMIT cases done", env.clock.cycle, env.name, case_count[1]);

    applied_cases();

    // Summarize the outcomes
    for (int kind = 0; kind < 2; kind++) begin
      string line;
      line = "";
      for (int code = 0; code < 16; code++)
      if (reason_count[kind][code] != 0)
        line = {line, $sformatf(" %0d:%0d", code, reason_count[kind][code])};
      $display("[%0d] %s: %0d %s cases, outcomes by code%s", env.clock.cycle, env.name,
               case_count[kind], kind == 0 ? "START" : "COMMIT", line);
    end
    env.finish();
  end
endmodule
