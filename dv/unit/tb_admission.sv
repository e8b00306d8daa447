// Admission control unit test

`timescale 1ns / 1ps

module tb_admission;
  import bw_pkg::*;

  localparam real ClockPeriod = 1.667;
  localparam int unsigned FrontEndReactionTicks = 80;
  localparam int unsigned DrainCycles = 8;
  localparam int unsigned QuietCycles = 16;
  localparam int unsigned RandomCycles = 40_000;
  localparam int unsigned RxLevelW = $clog2(RxFifoDepth + 1);
  localparam int unsigned ResumeLevel = 12;
  localparam int unsigned FullWaitLevel = 96;
  localparam int unsigned LongWaitCycles = 64;

  typedef logic [NumLinks-1:0][RxLevelW-1:0] rx_levels_t;

  // Inputs of one cycle, as the model sees them
  typedef struct packed {
    page_count_t used;
    logic active;
    cfg_set_t set;
    slot_count_t free_slots;
    logic drainable;
    logic truncated;
    logic forced;
    logic drop_ahead;
    link_mask_t waiting;
    link_mask_t armed_hold;
    link_mask_t dead;
    link_mask_t passed;
    rx_levels_t levels;
  } adm_inputs_t;

  // Model state
  typedef struct packed {
    logic active;
    logic high_reached;
    logic below_low;
    logic slots_low;
    logic drop_ahead;
    logic full_wait;
  } sample_t;

  logic clk;
  logic rst_n;
  logic core_rst_n;
  page_count_t bm_adm_used;
  logic st_adm_active;
  cfg_set_t st_adm_set;
  slot_count_t st_adm_free_slots;
  logic st_adm_drainable;
  logic st_adm_truncated;
  logic st_adm_forced;
  logic st_adm_drop_ahead;
  link_mask_t rtr_adm_waiting;
  link_mask_t rtr_adm_armed_hold;
  link_mask_t wm_adm_dead;
  link_mask_t wm_adm_passed;
  rx_levels_t rx_adm_level;
  logic adm_st_overload;
  logic adm_st_force;
  link_mask_t fe_hold;
  link_mask_t adm_rtr_crowded;
  logic adm_cfg_overload;
  link_mask_t adm_cfg_hold;
  adm_events_t adm_mon_events;

  // Model
  sample_t model_sample;
  logic model_overload;
  logic model_force;
  int unsigned model_undrained;
  int unsigned model_quiet;
  link_mask_t model_hold;
  link_mask_t model_overload_hold;
  link_mask_t model_crowded;
  int unsigned model_wait_run[NumLinks];
  adm_events_t model_events;

  // Scoreboard
  int unsigned errors;
  int unsigned checks;
  int unsigned edge_count;
  int unsigned overload_entries;
  int unsigned hold_cycles;
  int unsigned exempt_cycles;
  int unsigned force_cycles;
  int unsigned slot_overloads;
  int unsigned wait_holds;
  int unsigned drop_holds;
  int unsigned low_page_refusals;
  int unsigned unmasked_holds;
  int unsigned kept_holds;
  int unsigned kept_releases;
  int unsigned long_wait_holds;
  int unsigned dead_wait_holds;
  int unsigned crowded_reports;
  int unsigned armed_wait_holds;
  int unsigned full_wait_overloads;
  string test_name;

  bw_admission u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .bm_adm_used(bm_adm_used),
      .st_adm_active(st_adm_active),
      .st_adm_set(st_adm_set),
      .st_adm_free_slots(st_adm_free_slots),
      .st_adm_drainable(st_adm_drainable),
      .st_adm_truncated(st_adm_truncated),
      .st_adm_forced(st_adm_forced),
      .st_adm_drop_ahead(st_adm_drop_ahead),
      .rtr_adm_waiting(rtr_adm_waiting),
      .rtr_adm_armed_hold(rtr_adm_armed_hold),
      .wm_adm_dead(wm_adm_dead),
      .wm_adm_passed(wm_adm_passed),
      .rx_adm_level(rx_adm_level),
      .adm_st_overload(adm_st_overload),
      .adm_st_force(adm_st_force),
      .fe_hold(fe_hold),
      .adm_rtr_crowded(adm_rtr_crowded),
      .adm_cfg_overload(adm_cfg_overload),
      .adm_cfg_hold(adm_cfg_hold),
      .adm_mon_events(adm_mon_events)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  // Reporting
  function automatic void fail(string message);
    errors++;
    $error("%s: %s (edge %0d)", test_name, message, edge_count);
  endfunction

  function automatic void expect_equal(string what, longint unsigned actual,
                                       longint unsigned expected);
    checks++;
    if (actual != expected) begin
      fail($sformatf("%s is 0x%0h, expected 0x%0h", what, actual, expected));
    end
  endfunction

  // Slices that can open during the hold reaction, plus one
  function automatic int unsigned slot_reserve(int unsigned slice_ticks);
    return (FrontEndReactionTicks + slice_ticks - 1) / slice_ticks + 1;
  endfunction

  function automatic adm_inputs_t current_inputs();
    adm_inputs_t inputs;
    inputs.used = bm_adm_used;
    inputs.active = st_adm_active;
    inputs.set = st_adm_set;
    inputs.free_slots = st_adm_free_slots;
    inputs.drainable = st_adm_drainable;
    inputs.truncated = st_adm_truncated;
    inputs.forced = st_adm_forced;
    inputs.drop_ahead = st_adm_drop_ahead;
    inputs.waiting = rtr_adm_waiting;
    inputs.armed_hold = rtr_adm_armed_hold;
    inputs.dead = wm_adm_dead;
    inputs.passed = wm_adm_passed;
    inputs.levels = rx_adm_level;
    return inputs;
  endfunction

  // Reset the model to the values the specification gives for a core in reset
  function automatic void model_reset();
    model_sample = '0;
    model_overload = 1'b0;
    model_force = 1'b0;
    model_undrained = 0;
    model_quiet = 0;
    model_hold = '1;
    model_overload_hold = '0;
    model_crowded = '0;
    model_wait_run = '{default: 0};
    model_events = '0;
    model_events.hold_active = 1'b1;
  endfunction

  // Advance the model by one cycle. Overload follows the occupancy, slots, waiting links, waiting
  // receivers and dropped hits two cycles later, and fe_hold and the forced-close request follow
  // overload one cycle later. Overload clears only after 16 cycles in a row with no live link
  // waiting, and not while a waiting receiver sets it.
  function automatic void model_step(adm_inputs_t inputs);
    link_mask_t held_before;
    logic overload_next;
    link_mask_t hold_next;
    link_mask_t exempt_links;
    link_mask_t kept_links;
    link_mask_t long_waiters;
    logic overloaded_now;
    logic caught_up;

    held_before = model_hold;
    caught_up = model_quiet >= QuietCycles && !model_sample.drop_ahead;
    if (!model_sample.active) begin
      overload_next = 1'b0;
    end else if (!model_overload) begin
      overload_next = model_sample.high_reached || model_sample.slots_low || model_sample.full_wait;
    end else begin
      overload_next = !(model_sample.below_low && !model_sample.slots_low && caught_up &&
                        !model_sample.full_wait);
    end

    // Every link is held whatever the masks. With nothing to drain, links that have not passed
    // the oldest open slice are exempt, and a live waiting link has passed it too.
    overloaded_now = inputs.active && model_overload;
    hold_next = '0;
    if (overloaded_now && inputs.set.policy == POLICY_HOLD) begin
      if (inputs.drainable) begin
        hold_next = '1;
      end else begin
        exempt_links = ~(inputs.passed | (inputs.waiting & ~inputs.dead));
        hold_next = ~exempt_links;
      end
    end

    model_overload_hold = hold_next;

    // A link that has waited in this cycle and the 63 before it, or waits with more than 12
    // entries in its receiver, is held, overload or not, under the newest open slice's HOLD or
    // when its head's slice may open with an armed HOLD set. Dead links count too.
    long_waiters = '0;
    for (int link = 0; link < NumLinks; link++) begin
      if (inputs.waiting[link]) model_wait_run[link]++;
      else model_wait_run[link] = 0;
      long_waiters[link] = model_wait_run[link] >= LongWaitCycles ||
          (model_wait_run[link] != 0 && int'(inputs.levels[link]) > ResumeLevel);
    end
    if (inputs.active) begin
      if (inputs.set.policy != POLICY_HOLD) long_waiters = long_waiters & inputs.armed_hold;
      if ((long_waiters & ~hold_next) != '0) long_wait_holds++;
      if ((long_waiters & inputs.dead & ~hold_next) != '0) dead_wait_holds++;
      if (inputs.set.policy != POLICY_HOLD && (long_waiters & ~hold_next) != '0) armed_wait_holds++;
      hold_next = hold_next | long_waiters;
    end

    // During a run a held link stays held while its receiver held more than 12 entries, whatever
    // overload, the policy and the masks do
    kept_links = '0;
    if (inputs.active) begin
      for (int link = 0; link < NumLinks; link++) begin
        kept_links[link] = model_hold[link] && (int'(inputs.levels[link]) > ResumeLevel);
        if (model_hold[link] && !hold_next[link] && int'(inputs.levels[link]) == ResumeLevel) begin
          kept_releases++;
        end
      end
    end
    if ((kept_links & ~hold_next) != '0) kept_holds++;
    hold_next = hold_next | kept_links;

    model_events.overload_entered = overload_next && !model_overload;
    model_events.hold_active = hold_next != '0;
    model_events.slice_truncated = inputs.truncated;
    model_events.forced_close = inputs.forced;

    // A forced close needs the page count at or above LOW, as overload sees it, and eight cycles
    // in a row with nothing to drain
    model_undrained = inputs.drainable ? 0 : model_undrained + 1;
    model_force = overloaded_now && !model_sample.below_low && (model_undrained >= DrainCycles);
    model_hold = hold_next;
    model_overload = overload_next;

    // Report the live links with more than 12 entries to the router while the policy is HOLD
    model_crowded = '0;
    if (inputs.active && inputs.set.policy == POLICY_HOLD) begin
      for (int link = 0; link < NumLinks; link++) begin
        model_crowded[link] = !inputs.dead[link] && int'(inputs.levels[link]) > ResumeLevel;
      end
    end
    if (model_crowded != '0) crowded_reports++;

    model_sample.active = inputs.active;
    model_sample.high_reached = inputs.used >= inputs.set.high;
    model_sample.below_low = inputs.used < inputs.set.low;
    model_sample.slots_low = 32'(inputs.free_slots) <= slot_reserve(32'(inputs.set.slice_ticks));
    model_sample.drop_ahead = inputs.drop_ahead;

    // Under TRUNCATE a waiting link, dead or live, with more than 96 entries sets overload, unless
    // it is held or a HOLD set is armed
    model_sample.full_wait = 1'b0;
    if (inputs.set.policy == POLICY_TRUNCATE) begin
      for (int link = 0; link < NumLinks; link++) begin
        if (inputs.waiting[link] && !inputs.armed_hold[link] && !held_before[link] &&
            int'(inputs.levels[link]) > FullWaitLevel) begin
          model_sample.full_wait = 1'b1;
        end
      end
    end
    model_quiet = ((inputs.waiting & ~inputs.dead) != '0) ? 0 : model_quiet + 1;
  endfunction

  // Follow the unit's own reset stage, which holds its logic in reset for a few edges more
  bw_reset_stage_model core_reset_model (
      .clk        (clk),
      .rst_n      (rst_n),
      .stage      (),
      .local_rst_n(core_rst_n)
  );

  // Compare every output with the model before each edge, then advance the model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !core_rst_n) begin
      model_reset();
    end else begin
      edge_count++;
      expect_equal("adm_st_overload", adm_st_overload, model_overload);
      expect_equal("adm_cfg_overload", adm_cfg_overload, model_overload);
      expect_equal("fe_hold", fe_hold, model_hold);
      expect_equal("adm_cfg_hold", adm_cfg_hold, model_hold);
      expect_equal("adm_st_force", adm_st_force, model_force);
      expect_equal("adm_rtr_crowded", adm_rtr_crowded, model_crowded);
      expect_equal("adm_mon_events", adm_mon_events, model_events);
      if (adm_mon_events.overload_entered) overload_entries++;
      if (model_sample.active && !model_overload && model_sample.full_wait &&
          !model_sample.high_reached && !model_sample.slots_low) begin
        full_wait_overloads++;
      end
      if (fe_hold != '0) hold_cycles++;
      if (adm_st_force) force_cycles++;
      if (model_overload && model_sample.below_low && !model_sample.slots_low) begin
        if (model_quiet < QuietCycles) wait_holds++;
        else if (model_sample.drop_ahead) drop_holds++;
      end
      if (model_overload && model_sample.below_low && model_undrained + 1 >= DrainCycles &&
          !st_adm_drainable) begin
        low_page_refusals++;
      end
      model_step(current_inputs());
      if (model_sample.slots_low && !model_sample.high_reached) slot_overloads++;
      if (model_hold != '0 && !st_adm_drainable) exempt_cycles++;
      if ((model_overload_hold & ~st_adm_set.link_mask) != '0) unmasked_holds++;
    end
  end

  // Hold must be raised on every link at any time the core is in reset. A random start can
  // leave the reset stage already low, which gives the simulator no falling edge to clear the
  // unit's flops at, so they clear at the first edge of the run and the check starts after it.
  bit first_edge_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && first_edge_seen) begin
      expect_equal("fe_hold in reset", fe_hold, {NumLinks{1'b1}});
    end
    first_edge_seen = 1'b1;
  end

  // Stimulus helpers, all driven at the falling edge

  task automatic idle_inputs();
    bm_adm_used = page_count_t'(16);
    st_adm_active = 1'b0;
    st_adm_set = '0;
    st_adm_set.slice_ticks = slice_ticks_t'(256);
    st_adm_set.link_mask = '1;
    st_adm_set.policy = POLICY_HOLD;
    st_adm_set.high = page_count_t'(6144);
    st_adm_set.low = page_count_t'(4096);
    st_adm_free_slots = slot_count_t'(24);
    st_adm_drainable = 1'b1;
    st_adm_truncated = 1'b0;
    st_adm_forced = 1'b0;
    st_adm_drop_ahead = 1'b0;
    rtr_adm_waiting = '0;
    rtr_adm_armed_hold = '0;
    wm_adm_dead = '0;
    wm_adm_passed = '0;
    rx_adm_level = '0;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  // Set the page count and check the exact cycle overload and hold respond
  task automatic step_used(int unsigned used, bit expect_overload, string what);
    bit previous;
    previous = adm_cfg_overload;
    bm_adm_used = page_count_t'(used);
    @(negedge clk);
    expect_equal({what, ": overload after 1 cycle"}, adm_cfg_overload, previous);
    @(negedge clk);
    expect_equal({what, ": overload after 2 cycles"}, adm_cfg_overload, expect_overload);
    @(negedge clk);
    expect_equal({what, ": hold after 3 cycles"}, fe_hold != '0,
                 expect_overload && st_adm_set.policy == POLICY_HOLD);
    wait_cycles(3);
  endtask

  task automatic test_reset_hold();
    $display("[%0d] reset: hold on every link in reset, released after", edge_count);
    idle_inputs();
    rst_n = 1'b0;
    wait_cycles(4);
    expect_equal("fe_hold in reset", fe_hold, {NumLinks{1'b1}});
    rst_n = 1'b1;
    wait_cycles(3);
    expect_equal("fe_hold after reset", fe_hold, '0);
    expect_equal("overload after reset", adm_cfg_overload, 0);
  endtask

  task automatic test_hysteresis();
    $display("[%0d] hysteresis at HIGH-1, HIGH, LOW, LOW-1", edge_count);
    idle_inputs();
    st_adm_active = 1'b1;
    st_adm_set.high = page_count_t'(1000);
    st_adm_set.low = page_count_t'(500);
    wait_cycles(4);
    step_used(999, 0, "HIGH-1");
    step_used(1000, 1, "HIGH");
    step_used(999, 1, "HIGH-1 while overloaded");
    step_used(500, 1, "LOW");
    step_used(499, 0, "LOW-1");
    step_used(999, 0, "HIGH-1 after clearing");
    step_used(8192, 1, "full buffer");
    step_used(0, 0, "empty buffer");
  endtask

  task automatic test_slot_reserve();
    int unsigned lengths[10] = '{16, 19, 20, 26, 27, 39, 40, 79, 80, 4096};
    $display("[%0d] slot reserve by slice length", edge_count);
    idle_inputs();
    st_adm_active = 1'b1;
    bm_adm_used = page_count_t'(100);
    foreach (lengths[index]) begin
      int unsigned reserve = slot_reserve(lengths[index]);
      st_adm_set.slice_ticks = slice_ticks_t'(lengths[index]);
      st_adm_free_slots = slot_count_t'(reserve + 1);
      wait_cycles(3);
      expect_equal($sformatf("L=%0d, %0d free slots", lengths[index], reserve + 1),
                   adm_cfg_overload, 0);
      st_adm_free_slots = slot_count_t'(reserve);
      wait_cycles(3);
      expect_equal($sformatf("L=%0d, %0d free slots", lengths[index], reserve), adm_cfg_overload,
                   1);
      st_adm_free_slots = slot_count_t'(reserve + 1);
      wait_cycles(3);
      expect_equal($sformatf("L=%0d, slots back above the reserve", lengths[index]),
                   adm_cfg_overload, 0);
    end

    // Slots above the reserve do not clear overload while pages stay at or above LOW
    st_adm_set.slice_ticks = slice_ticks_t'(256);
    bm_adm_used = page_count_t'(4096);
    st_adm_free_slots = slot_count_t'(2);
    wait_cycles(3);
    expect_equal("slots at the reserve", adm_cfg_overload, 1);
    st_adm_free_slots = slot_count_t'(20);
    wait_cycles(3);
    expect_equal("slots freed, pages at LOW", adm_cfg_overload, 1);
    bm_adm_used = page_count_t'(4095);
    wait_cycles(3);
    expect_equal("pages below LOW", adm_cfg_overload, 0);

    // Pages below LOW do not clear overload while the slots stay at the reserve
    st_adm_free_slots = slot_count_t'(0);
    wait_cycles(3);
    bm_adm_used = page_count_t'(16);
    wait_cycles(6);
    expect_equal("no free slot, pages low", adm_cfg_overload, 1);
    st_adm_free_slots = slot_count_t'(32);
    wait_cycles(3);
    expect_equal("every slot free", adm_cfg_overload, 0);
  endtask

  task automatic test_exemption();
    link_mask_t mask = 24'hF0_FF0F;
    link_mask_t passed = 24'h33_3333;
    $display("[%0d] exemption of links inside the oldest open slice", edge_count);
    idle_inputs();
    st_adm_active = 1'b1;
    st_adm_set.link_mask = mask;
    wm_adm_passed = passed;
    bm_adm_used = page_count_t'(7000);
    wait_cycles(4);
    expect_equal("hold with a drainable slice", fe_hold, {NumLinks{1'b1}});
    expect_equal("no forced close with a drainable slice", adm_st_force, 0);
    st_adm_drainable = 1'b0;
    wait_cycles(1);
    expect_equal("hold with nothing to drain", fe_hold, passed);
    expect_equal("no forced close before the drain settles", adm_st_force, 0);
    wait_cycles(7);
    expect_equal("forced close requested", adm_st_force, 1);
    wm_adm_passed = '1;
    wait_cycles(1);
    expect_equal("hold once every link passed", fe_hold, {NumLinks{1'b1}});
    wm_adm_passed = '0;
    wait_cycles(1);
    expect_equal("hold with every link inside", fe_hold, '0);
    st_adm_drainable = 1'b1;
    wait_cycles(1);
    expect_equal("hold with a drainable slice again", fe_hold, {NumLinks{1'b1}});
    expect_equal("forced close withdrawn", adm_st_force, 0);

    // TRUNCATE holds nothing, but still asks for the forced close
    st_adm_set.policy = POLICY_TRUNCATE;
    st_adm_drainable = 1'b0;
    wait_cycles(8);
    expect_equal("hold under TRUNCATE", fe_hold, '0);
    expect_equal("forced close under TRUNCATE", adm_st_force, 1);
    bm_adm_used = page_count_t'(16);
    wait_cycles(3);
    expect_equal("forced close after overload", adm_st_force, 0);
  endtask

  // Overload stays set while a live link waits beyond the window or the next slice starts at or
  // before a dropped hit, and clears 16 cycles after the last waiting cycle
  task automatic test_caught_up();
    link_mask_t mask = 24'h0F_F0FF;
    $display("[%0d] overload kept while links wait or drops lie ahead", edge_count);
    idle_inputs();
    st_adm_active = 1'b1;
    st_adm_set.link_mask = mask;
    bm_adm_used = page_count_t'(7000);
    rtr_adm_waiting = 24'h00_0100;
    wait_cycles(4);
    expect_equal("overload at HIGH", adm_cfg_overload, 1);

    // Pages below LOW, a link still waiting
    bm_adm_used = page_count_t'(100);
    wait_cycles(40);
    expect_equal("overload while a link waits", adm_cfg_overload, 1);

    // Release the wait and find the exact cycle overload clears
    rtr_adm_waiting = '0;
    wait_cycles(QuietCycles);
    expect_equal("overload 16 cycles after the wait", adm_cfg_overload, 1);
    @(negedge clk);
    expect_equal("overload 17 cycles after the wait", adm_cfg_overload, 0);
    @(negedge clk);
    expect_equal("hold after overload cleared", fe_hold, '0);

    // A wait of one cycle, just before the pages fall, delays the clear as long
    bm_adm_used = page_count_t'(7000);
    wait_cycles(4);
    rtr_adm_waiting = 24'h80_0000;
    @(negedge clk);
    rtr_adm_waiting = '0;
    bm_adm_used = page_count_t'(100);
    wait_cycles(QuietCycles);
    expect_equal("overload after a short wait", adm_cfg_overload, 1);
    @(negedge clk);
    expect_equal("overload cleared after a short wait", adm_cfg_overload, 0);

    // A dead link does not keep overload set
    bm_adm_used = page_count_t'(7000);
    wait_cycles(4);
    rtr_adm_waiting = 24'h00_0003;
    wm_adm_dead = 24'h00_0003;
    bm_adm_used = page_count_t'(100);
    wait_cycles(QuietCycles + 4);
    expect_equal("overload with only dead links waiting", adm_cfg_overload, 0);
    wm_adm_dead = 24'h00_0001;
    wait_cycles(4);
    rtr_adm_waiting = '0;
    wm_adm_dead = '0;

    // A dropped hit at or after the next start keeps overload set
    bm_adm_used = page_count_t'(7000);
    st_adm_drop_ahead = 1'b1;
    wait_cycles(4);
    bm_adm_used = page_count_t'(100);
    wait_cycles(QuietCycles + 10);
    expect_equal("overload while a dropped hit lies ahead", adm_cfg_overload, 1);
    st_adm_drop_ahead = 1'b0;
    @(negedge clk);
    expect_equal("overload 1 cycle after the drops", adm_cfg_overload, 1);
    @(negedge clk);
    expect_equal("overload 2 cycles after the drops", adm_cfg_overload, 0);

    // With nothing to drain, waiting links stay held beside the passed ones
    bm_adm_used = page_count_t'(7000);
    wm_adm_passed = 24'h00_000F;
    rtr_adm_waiting = 24'h00_F000;
    st_adm_drainable = 1'b0;
    wait_cycles(4);
    expect_equal("hold on passed and waiting links", fe_hold, 24'h00_F00F);
    st_adm_drainable = 1'b1;
    @(negedge clk);
    expect_equal("hold on every link with a drain", fe_hold, {NumLinks{1'b1}});
    rtr_adm_waiting = '0;
    wm_adm_passed = '0;
    bm_adm_used = page_count_t'(100);
    wait_cycles(QuietCycles + 4);
    expect_equal("overload at the end", adm_cfg_overload, 0);
  endtask

  // Links outside the newest slice's mask, in no mask at all, are held like the others, and a
  // mask change moves no hold while a closed slice can drain
  task automatic test_unmasked_links();
    link_mask_t mask = 24'h7F_FFBE;
    link_mask_t outside = ~mask;
    link_mask_t passed = 24'h00_0041;
    link_mask_t waiting = 24'h80_0100;
    $display("[%0d] every link held whatever the masks", edge_count);
    idle_inputs();
    st_adm_active = 1'b1;
    st_adm_set.link_mask = mask;
    bm_adm_used = page_count_t'(7000);
    wait_cycles(4);
    expect_equal("hold on links outside the mask", fe_hold & outside, outside);
    expect_equal("hold with a drainable slice", fe_hold, {NumLinks{1'b1}});

    // A mask that drops every link changes nothing
    st_adm_set.link_mask = '0;
    @(negedge clk);
    expect_equal("hold with an empty mask", fe_hold, {NumLinks{1'b1}});
    st_adm_set.link_mask = mask;

    // With nothing to drain, passed and waiting links stay held inside and outside the mask
    st_adm_drainable = 1'b0;
    wm_adm_passed = passed;
    rtr_adm_waiting = waiting;
    @(negedge clk);
    expect_equal("passed and waiting links held with nothing to drain", fe_hold, passed | waiting);
    expect_equal("outside links held only once passed or waiting", fe_hold & outside,
                 (passed | waiting) & outside);

    // A dead waiting link outside the mask is exempt
    wm_adm_dead = 24'h80_0000;
    @(negedge clk);
    expect_equal("dead waiting link exempt", fe_hold, passed | 24'h00_0100);
    wm_adm_dead = '0;
    rtr_adm_waiting = '0;
    wm_adm_passed = '0;
    st_adm_drainable = 1'b1;
    @(negedge clk);
    expect_equal("every link held again once a slice can drain", fe_hold, {NumLinks{1'b1}});

    // TRUNCATE holds nothing, whatever the mask
    st_adm_set.policy = POLICY_TRUNCATE;
    @(negedge clk);
    expect_equal("unmasked links under TRUNCATE", fe_hold, '0);
    st_adm_set.policy = POLICY_HOLD;
    bm_adm_used = page_count_t'(100);
    wait_cycles(QuietCycles + 4);
    expect_equal("overload at the end", adm_cfg_overload, 0);
    expect_equal("hold at the end", fe_hold, '0);
  endtask

  // A held link stays held while its receiver holds more than 12 entries, and is released in the
  // cycle after its level reaches 12. A link that was not held is never raised this way.
  task automatic test_receiver_level();
    link_mask_t mask = 24'h00_FF7F;
    $display("[%0d] held links kept until their receiver can take a burst", edge_count);
    idle_inputs();
    st_adm_active = 1'b1;
    st_adm_set.link_mask = mask;
    bm_adm_used = page_count_t'(7000);
    wait_cycles(4);
    expect_equal("hold under overload", fe_hold, {NumLinks{1'b1}});

    // Hold only the passed links with nothing to drain, which leaves link 7 unheld
    st_adm_drainable = 1'b0;
    wm_adm_passed = mask;
    @(negedge clk);
    expect_equal("hold on the passed links", fe_hold, mask);

    // Fill the receivers of links 2, 3, 5 and 7 (7 has not passed, so is not held)
    rx_adm_level[2] = RxLevelW'(ResumeLevel);
    rx_adm_level[3] = RxLevelW'(ResumeLevel + 1);
    rx_adm_level[5] = RxLevelW'(RxFifoDepth);
    rx_adm_level[7] = RxLevelW'(RxFifoDepth);
    bm_adm_used = page_count_t'(100);
    wait_cycles(2);
    expect_equal("overload clears", adm_cfg_overload, 0);
    expect_equal("hold in the cycle overload clears", fe_hold, mask);
    @(negedge clk);
    expect_equal("hold kept on links 3 and 5", fe_hold, 24'h00_0028);
    wait_cycles(20);
    expect_equal("hold still kept on links 3 and 5", fe_hold, 24'h00_0028);

    // Link 3 drains to 12 and is released at the next edge. A later rise does not raise it again.
    rx_adm_level[3] = RxLevelW'(ResumeLevel);
    @(negedge clk);
    expect_equal("link 3 released at 12 entries", fe_hold, 24'h00_0020);
    rx_adm_level[3] = RxLevelW'(RxFifoDepth);
    wait_cycles(3);
    expect_equal("link 3 not raised again", fe_hold, 24'h00_0020);

    // The kept hold outlives a switch to TRUNCATE and a mask without the link
    st_adm_set.policy = POLICY_TRUNCATE;
    st_adm_set.link_mask = 24'h00_000F;
    wait_cycles(3);
    expect_equal("link 5 kept under TRUNCATE, outside the mask", fe_hold, 24'h00_0020);
    st_adm_drainable = 1'b1;
    wm_adm_passed = '0;

    // Overload comes back under TRUNCATE, and the kept link stays held alone
    bm_adm_used = page_count_t'(7000);
    wait_cycles(4);
    expect_equal("overload under TRUNCATE", adm_cfg_overload, 1);
    expect_equal("only the kept link held under TRUNCATE", fe_hold, 24'h00_0020);
    bm_adm_used = page_count_t'(100);
    st_adm_set.policy = POLICY_HOLD;
    st_adm_set.link_mask = mask;
    wait_cycles(4);

    // The end of a run releases a kept link at once
    st_adm_active = 1'b0;
    @(negedge clk);
    expect_equal("kept link released at the end of the run", fe_hold, '0);
    rx_adm_level = '0;
    wait_cycles(2);
  endtask

  // Under HOLD a link that waits in 64 cycles in a row is held on its own, without overload, for
  // as long as it waits and then while its receiver holds more than 12 entries
  task automatic test_long_wait();
    link_mask_t waiting = 24'h00_2010;
    $display("[%0d] links held after waiting 64 cycles in a row", edge_count);
    idle_inputs();
    st_adm_active = 1'b1;
    wait_cycles(4);

    // Break a wait after 63 cycles, then start a new one
    rtr_adm_waiting = waiting;
    wait_cycles(LongWaitCycles - 1);
    rtr_adm_waiting = '0;
    wait_cycles(2);
    expect_equal("hold after 63 waiting cycles", fe_hold, '0);
    rtr_adm_waiting = waiting;
    wait_cycles(LongWaitCycles - 1);
    expect_equal("hold after 63 cycles of a new wait", fe_hold, '0);
    @(negedge clk);
    expect_equal("hold on the links that waited 64 cycles", fe_hold, waiting);
    expect_equal("no overload from a long wait", adm_cfg_overload, 0);
    expect_equal("hold event without overload", adm_mon_events.hold_active, 1);

    // A link that dies while it waits keeps its hold, as the live one does
    wm_adm_dead = 24'h00_2000;
    wait_cycles(2);
    expect_equal("hold on the dead and the live waiting link", fe_hold, waiting);
    wait_cycles(200);
    expect_equal("hold during a long wait", fe_hold, waiting);
    expect_equal("still no overload", adm_cfg_overload, 0);

    // The end of the wait releases the links, unless a receiver is crowded
    rx_adm_level[4] = RxLevelW'(ResumeLevel + 1);
    rtr_adm_waiting = '0;
    wait_cycles(3);
    expect_equal("hold kept by the receiver level", fe_hold, 24'h00_0010);
    rx_adm_level[4] = RxLevelW'(ResumeLevel);
    wait_cycles(2);
    expect_equal("hold released at 12 entries", fe_hold, '0);
    wm_adm_dead = '0;

    // A waiting link with more than 12 entries is held at once, and 12 entries are not enough
    rx_adm_level[7] = RxLevelW'(ResumeLevel);
    rx_adm_level[9] = RxLevelW'(ResumeLevel + 1);
    rtr_adm_waiting = 24'h00_0280;
    @(negedge clk);
    expect_equal("hold on a waiting link above 12 entries", fe_hold, 24'h00_0200);
    rtr_adm_waiting = 24'h00_0080;
    rx_adm_level[9] = '0;
    rx_adm_level[7] = RxLevelW'(ResumeLevel + 1);
    @(negedge clk);
    expect_equal("hold moves to the newly crowded waiting link", fe_hold, 24'h00_0080);
    rtr_adm_waiting = '0;
    wait_cycles(3);
    expect_equal("crowded link kept after its wait", fe_hold, 24'h00_0080);
    rx_adm_level[7] = '0;
    wait_cycles(2);
    expect_equal("crowded link released", fe_hold, '0);

    // TRUNCATE holds no waiting link
    st_adm_set.policy = POLICY_TRUNCATE;
    rx_adm_level[5] = RxLevelW'(RxFifoDepth);
    rtr_adm_waiting = waiting;
    wait_cycles(LongWaitCycles + 20);
    expect_equal("hold of a long or crowded wait under TRUNCATE", fe_hold, '0);
    rx_adm_level[5] = '0;

    // A switch to HOLD during the wait counts the cycles already waited
    st_adm_set.policy = POLICY_HOLD;
    wait_cycles(2);
    expect_equal("hold once the policy is HOLD", fe_hold, waiting);

    // The end of the run releases the link at once
    st_adm_active = 1'b0;
    wait_cycles(2);
    expect_equal("hold after the run", fe_hold, '0);
    rtr_adm_waiting = '0;
    rx_adm_level = '0;
    wait_cycles(2);
  endtask

  // Under HOLD the wait rule holds a dead link as well, while overload keeps ignoring it. A dead
  // link that resumes far ahead of a window that cannot move is readmitted only at the next
  // close, so it must be held on its own.
  task automatic test_dead_wait();
    link_mask_t dead = 24'h00_0060;
    $display("[%0d] dead links held by the wait rule, overload not kept by them", edge_count);
    idle_inputs();
    st_adm_active = 1'b1;
    wm_adm_dead = dead;
    wait_cycles(4);

    // Link 5 waits dead for 63 cycles, then for the 64th
    rtr_adm_waiting = 24'h00_0020;
    wait_cycles(LongWaitCycles - 1);
    expect_equal("hold of a dead link after 63 waiting cycles", fe_hold, '0);
    @(negedge clk);
    expect_equal("hold of a dead link after 64 waiting cycles", fe_hold, 24'h00_0020);
    expect_equal("no overload from a dead wait", adm_cfg_overload, 0);

    // Link 6 waits dead with 13 entries and is held at once
    rx_adm_level[6] = RxLevelW'(ResumeLevel + 1);
    rtr_adm_waiting = 24'h00_0060;
    @(negedge clk);
    expect_equal("hold of a crowded dead waiting link", fe_hold, 24'h00_0060);

    // Overload from pages comes and goes while both still wait, and the wait rule outlasts it
    bm_adm_used = page_count_t'(7000);
    wait_cycles(4);
    expect_equal("overload at HIGH", adm_cfg_overload, 1);
    bm_adm_used = page_count_t'(100);
    wait_cycles(3);
    expect_equal("overload clears with only dead links waiting", adm_cfg_overload, 0);
    @(negedge clk);
    expect_equal("dead waiting links held after the overload", fe_hold, 24'h00_0060);

    // With nothing to drain, the overload exemption still ignores dead waiting links, and only the
    // wait rule holds them
    st_adm_drainable = 1'b0;
    rtr_adm_waiting = 24'h00_0160;
    bm_adm_used = page_count_t'(7000);
    wait_cycles(4);
    expect_equal("overload hold on live waiting and dead held links", fe_hold, 24'h00_0160);
    bm_adm_used = page_count_t'(100);
    st_adm_drainable = 1'b1;
    rtr_adm_waiting = 24'h00_0060;
    wait_cycles(QuietCycles + 4);
    expect_equal("overload cleared once the live link stopped waiting", adm_cfg_overload, 0);
    expect_equal("dead waiting links still held", fe_hold, 24'h00_0060);

    // TRUNCATE holds no dead waiting link, apart from the kept crowded one
    st_adm_set.policy = POLICY_TRUNCATE;
    wait_cycles(2);
    expect_equal("dead waiting links under TRUNCATE", fe_hold, 24'h00_0040);
    rx_adm_level[6] = RxLevelW'(ResumeLevel);
    wait_cycles(2);
    expect_equal("crowded dead link released at 12 entries", fe_hold, '0);
    st_adm_set.policy = POLICY_HOLD;

    // Readmission ends nothing while a link still waits, and link 6 reaches 64 cycles later
    wm_adm_dead = '0;
    wait_cycles(2);
    expect_equal("readmitted link 5 still held while waiting", fe_hold, 24'h00_0020);
    wait_cycles(LongWaitCycles);
    expect_equal("readmitted links held after 64 waiting cycles", fe_hold, 24'h00_0060);
    rtr_adm_waiting = '0;
    wait_cycles(2);
    expect_equal("hold after the wait", fe_hold, '0);
    rx_adm_level = '0;
    wait_cycles(QuietCycles + 4);
  endtask

  // The router gets the live links with more than 12 entries, registered, while the policy is
  // HOLD, for its window-depth close gate
  task automatic test_crowded_report();
    $display("[%0d] crowded live links reported to the router under HOLD", edge_count);
    idle_inputs();
    st_adm_active = 1'b1;
    wait_cycles(4);
    rx_adm_level[0] = RxLevelW'(ResumeLevel + 1);
    rx_adm_level[1] = RxLevelW'(ResumeLevel);
    rx_adm_level[2] = RxLevelW'(RxFifoDepth);
    rx_adm_level[3] = RxLevelW'(RxFifoDepth);
    wm_adm_dead = 24'h00_0008;
    expect_equal("crowded before the edge", adm_rtr_crowded, '0);
    @(negedge clk);
    expect_equal("crowded live links one cycle later", adm_rtr_crowded, 24'h00_0005);
    wm_adm_dead = '0;
    @(negedge clk);
    expect_equal("crowded once link 3 is live", adm_rtr_crowded, 24'h00_000D);

    // Nothing is reported under TRUNCATE or outside a run, overload or not
    st_adm_set.policy = POLICY_TRUNCATE;
    @(negedge clk);
    expect_equal("crowded under TRUNCATE", adm_rtr_crowded, '0);
    st_adm_set.policy = POLICY_HOLD;
    bm_adm_used = page_count_t'(7000);
    wait_cycles(4);
    expect_equal("crowded under HOLD overload", adm_rtr_crowded, 24'h00_000D);
    st_adm_active = 1'b0;
    @(negedge clk);
    expect_equal("crowded outside a run", adm_rtr_crowded, '0);
    bm_adm_used = page_count_t'(16);
    rx_adm_level = '0;
    wait_cycles(4);
  endtask

  // The wait rule also applies under TRUNCATE to every link while the router flags an armed HOLD
  // set, and it still applies to every link under the newest slice's HOLD
  task automatic test_armed_hold();
    $display("[%0d] wait rule while a HOLD set is armed", edge_count);
    idle_inputs();
    st_adm_active = 1'b1;
    st_adm_set.policy = POLICY_TRUNCATE;
    wait_cycles(4);

    // Links 2 and 3 wait under TRUNCATE with no HOLD set armed
    rtr_adm_waiting = 24'h00_000C;
    wait_cycles(LongWaitCycles + 4);
    expect_equal("hold under TRUNCATE with nothing armed", fe_hold, '0);

    // A HOLD set is armed: both have waited long enough and are held in the next cycle
    rtr_adm_armed_hold = '1;
    @(negedge clk);
    expect_equal("hold of the waiting links once a HOLD set is armed", fe_hold, 24'h00_000C);
    expect_equal("no overload from the wait", adm_cfg_overload, 0);

    // A crowded link that starts to wait is held at once, and one that does not wait is not
    rtr_adm_waiting = 24'h00_001C;
    rx_adm_level[4] = RxLevelW'(ResumeLevel + 1);
    rx_adm_level[5] = RxLevelW'(ResumeLevel + 1);
    @(negedge clk);
    expect_equal("crowded waiting link held at once", fe_hold, 24'h00_001C);

    // Once the armed target opens the links are released, apart from the crowded link 4, which
    // its receiver level keeps
    rtr_adm_armed_hold = '0;
    @(negedge clk);
    expect_equal("links after the arm ends", fe_hold, 24'h00_0010);

    // Under the newest slice's HOLD every waiting link meets the wait rule, flagged or not
    st_adm_set.policy = POLICY_HOLD;
    rtr_adm_waiting = 24'h00_003C;
    @(negedge clk);
    expect_equal("every long or crowded waiter under HOLD", fe_hold, 24'h00_003C);
    rtr_adm_waiting = '0;
    rx_adm_level = '0;
    wait_cycles(3);
    expect_equal("hold after the waits", fe_hold, '0);
    wait_cycles(QuietCycles + 4);
  endtask

  // Under TRUNCATE a waiting link, dead or live, whose receiver holds more than 96 entries sets
  // overload two cycles later, unless it is held or a HOLD set is armed
  task automatic test_full_wait();
    $display("[%0d] overload from a waiting link with a full receiver under TRUNCATE", edge_count);
    idle_inputs();
    st_adm_active = 1'b1;
    st_adm_set.policy = POLICY_TRUNCATE;
    wait_cycles(QuietCycles + 4);

    // Link 9 waits with 96 entries, and link 10 holds 128 without waiting
    rtr_adm_waiting = 24'h00_0200;
    rx_adm_level[9] = RxLevelW'(FullWaitLevel);
    rx_adm_level[10] = RxLevelW'(RxFifoDepth);
    wait_cycles(LongWaitCycles + 4);
    expect_equal("overload at 96 entries", adm_cfg_overload, 0);
    expect_equal("hold at 96 entries", fe_hold, '0);

    // The 97th entry sets overload two cycles later, and holds no link
    rx_adm_level[9] = RxLevelW'(FullWaitLevel + 1);
    @(negedge clk);
    expect_equal("overload 1 cycle after 97 entries", adm_cfg_overload, 0);
    @(negedge clk);
    expect_equal("overload 2 cycles after 97 entries", adm_cfg_overload, 1);
    expect_equal("overload entry event", adm_mon_events.overload_entered, 1);
    @(negedge clk);
    expect_equal("hold under TRUNCATE", fe_hold, '0);

    // The drained receiver does not clear overload while the link waits, and the usual rule
    // clears it 17 cycles after the wait ends
    rx_adm_level[9] = RxLevelW'(40);
    wait_cycles(30);
    expect_equal("overload while the drained link waits", adm_cfg_overload, 1);
    rtr_adm_waiting = '0;
    wait_cycles(QuietCycles);
    expect_equal("overload 16 cycles after the wait", adm_cfg_overload, 1);
    @(negedge clk);
    expect_equal("overload 17 cycles after the wait", adm_cfg_overload, 0);

    // A dead waiting link counts too, and keeps overload set while its receiver stays full,
    // although its wait alone would not. Overload then clears two cycles after it drains.
    wm_adm_dead = 24'h00_0200;
    rtr_adm_waiting = 24'h00_0200;
    rx_adm_level[9] = RxLevelW'(FullWaitLevel + 1);
    wait_cycles(2);
    expect_equal("overload from a dead waiting link", adm_cfg_overload, 1);
    wait_cycles(QuietCycles + 10);
    expect_equal("overload kept by a dead waiting link's receiver", adm_cfg_overload, 1);
    rx_adm_level[9] = RxLevelW'(FullWaitLevel);
    @(negedge clk);
    expect_equal("overload 1 cycle after the dead link drained", adm_cfg_overload, 1);
    @(negedge clk);
    expect_equal("overload 2 cycles after the dead link drained", adm_cfg_overload, 0);
    wait_cycles(QuietCycles);
    expect_equal("overload later with the dead link waiting at 96", adm_cfg_overload, 0);

    // A link whose head lies in the slices of an armed HOLD set is held instead
    wm_adm_dead = '0;
    rtr_adm_waiting = 24'h00_0600;
    rtr_adm_armed_hold = 24'h00_0600;
    rx_adm_level[9] = RxLevelW'(RxFifoDepth);
    wait_cycles(QuietCycles + 4);
    expect_equal("overload from links of an armed HOLD set", adm_cfg_overload, 0);
    expect_equal("hold of the crowded links of an armed HOLD set", fe_hold, 24'h00_0600);

    // A held link with a full receiver sets no overload once the set is no longer armed either,
    // because its front end has stopped hits. It sets overload once it has been released.
    rtr_adm_armed_hold = '0;
    wait_cycles(QuietCycles + 4);
    expect_equal("overload from held links after the arm", adm_cfg_overload, 0);
    expect_equal("receiver-rule hold after the arm", fe_hold, 24'h00_0600);
    rx_adm_level[9] = RxLevelW'(ResumeLevel);
    rx_adm_level[10] = RxLevelW'(ResumeLevel);
    wait_cycles(4);
    expect_equal("hold released at 12 entries", fe_hold, '0);
    rx_adm_level[9] = RxLevelW'(FullWaitLevel + 1);
    wait_cycles(2);
    expect_equal("overload from the released link", adm_cfg_overload, 1);
    rtr_adm_waiting = '0;
    rx_adm_level = '0;
    wait_cycles(QuietCycles + 4);
    expect_equal("overload after the waits", adm_cfg_overload, 0);

    // Under HOLD a full waiting receiver sets no overload, and its link is held by the wait rule
    st_adm_set.policy = POLICY_HOLD;
    rtr_adm_waiting = 24'h00_0200;
    rx_adm_level[9] = RxLevelW'(RxFifoDepth);
    wait_cycles(QuietCycles + 4);
    expect_equal("overload under HOLD", adm_cfg_overload, 0);
    expect_equal("wait-rule hold under HOLD", fe_hold, 24'h00_0200);

    // After a switch to TRUNCATE the held link still sets no overload, as after a commit from
    // HOLD, while link 11, waiting unheld, sets it two cycles after the switch
    @(negedge clk);
    rtr_adm_waiting = 24'h00_0a00;
    rx_adm_level[11] = RxLevelW'(FullWaitLevel + 1);
    st_adm_set.policy = POLICY_TRUNCATE;
    @(negedge clk);
    expect_equal("overload 1 cycle after the switch to TRUNCATE", adm_cfg_overload, 0);
    @(negedge clk);
    expect_equal("overload 2 cycles after the switch to TRUNCATE", adm_cfg_overload, 1);
    rtr_adm_waiting = '0;
    rx_adm_level = '0;
    wait_cycles(QuietCycles + 4);
    expect_equal("overload at the end", adm_cfg_overload, 0);
  endtask

  // Only page overload forces a close
  task automatic test_force_pages();
    $display("[%0d] forced close needs PAGES_USED at or above LOW", edge_count);
    idle_inputs();
    st_adm_active = 1'b1;
    st_adm_drainable = 1'b0;

    // Overload from the slot ring alone
    bm_adm_used = page_count_t'(4095);
    st_adm_free_slots = slot_count_t'(1);
    wait_cycles(20);
    expect_equal("overload from slots", adm_cfg_overload, 1);
    expect_equal("no forced close below LOW", adm_st_force, 0);

    // Pages reach LOW: the request follows two cycles later
    bm_adm_used = page_count_t'(4096);
    @(negedge clk);
    expect_equal("forced close 1 cycle after LOW", adm_st_force, 0);
    @(negedge clk);
    expect_equal("forced close 2 cycles after LOW", adm_st_force, 1);
    bm_adm_used = page_count_t'(4095);
    @(negedge clk);
    expect_equal("forced close 1 cycle after LOW-1", adm_st_force, 1);
    @(negedge clk);
    expect_equal("forced close 2 cycles after LOW-1", adm_st_force, 0);

    // Overload from waiting links alone
    st_adm_free_slots = slot_count_t'(24);
    rtr_adm_waiting = 24'h00_0010;
    wait_cycles(20);
    expect_equal("overload from a waiting link", adm_cfg_overload, 1);
    expect_equal("no forced close from a waiting link", adm_st_force, 0);
    rtr_adm_waiting = '0;
    st_adm_drainable = 1'b1;
    wait_cycles(QuietCycles + 4);
    expect_equal("overload once nothing waits", adm_cfg_overload, 0);
  endtask

  task automatic test_epoch_change();
    $display("[%0d] policy and thresholds change with the newest slice", edge_count);
    idle_inputs();
    st_adm_active = 1'b1;
    bm_adm_used = page_count_t'(3000);
    st_adm_set.high = page_count_t'(4000);
    st_adm_set.low = page_count_t'(2000);
    wait_cycles(4);
    expect_equal("below the old HIGH", adm_cfg_overload, 0);

    // The newest slice opens with a lower HIGH
    st_adm_set.high = page_count_t'(3000);
    st_adm_set.low = page_count_t'(1000);
    @(negedge clk);
    expect_equal("new HIGH after 1 cycle", adm_cfg_overload, 0);
    @(negedge clk);
    expect_equal("new HIGH after 2 cycles", adm_cfg_overload, 1);
    @(negedge clk);
    expect_equal("hold under HOLD", fe_hold, {NumLinks{1'b1}});

    // The next epoch switches to TRUNCATE, and hold drops in the next cycle
    st_adm_set.policy = POLICY_TRUNCATE;
    @(negedge clk);
    expect_equal("hold after the switch to TRUNCATE", fe_hold, '0);
    expect_equal("overload kept across the switch", adm_cfg_overload, 1);

    // A higher LOW clears overload at once
    st_adm_set.low = page_count_t'(3001);
    wait_cycles(2);
    expect_equal("cleared by the new LOW", adm_cfg_overload, 0);

    // A run that ends clears overload
    st_adm_set.policy = POLICY_HOLD;
    st_adm_set.low = page_count_t'(1000);
    bm_adm_used = page_count_t'(5000);
    wait_cycles(4);
    expect_equal("overload before the run ends", adm_cfg_overload, 1);
    st_adm_active = 1'b0;
    @(negedge clk);
    expect_equal("hold once the run ended", fe_hold, '0);
    @(negedge clk);
    expect_equal("overload once the run ended", adm_cfg_overload, 0);
  endtask

  task automatic test_events();
    $display("[%0d] truncated and forced-close pulses", edge_count);
    idle_inputs();
    st_adm_active = 1'b1;
    st_adm_truncated = 1'b1;
    @(negedge clk);
    st_adm_truncated = 1'b0;
    st_adm_forced = 1'b1;
    expect_equal("slice truncated event", adm_mon_events.slice_truncated, 1);
    @(negedge clk);
    st_adm_forced = 1'b0;
    expect_equal("forced close event", adm_mon_events.forced_close, 1);
    expect_equal("slice truncated pulse", adm_mon_events.slice_truncated, 0);
    @(negedge clk);
    expect_equal("forced close pulse", adm_mon_events.forced_close, 0);
  endtask

  // Random traffic, with the page count walking across the thresholds
  task automatic random_inputs();
    int signed used = 16;
    int unsigned span;
    idle_inputs();
    st_adm_active = 1'b1;
    for (int unsigned count = 0; count < RandomCycles; count++) begin
      @(negedge clk);
      if ($urandom_range(1999) == 0) begin
        st_adm_set.policy = policy_e'($urandom_range(1));
        st_adm_set.slice_ticks = slice_ticks_t'($urandom_range(16, 120));
        st_adm_set.link_mask = link_mask_t'($urandom());
        st_adm_set.low = page_count_t'($urandom_range(100, 3000));
        st_adm_set.high = st_adm_set.low + page_count_t'($urandom_range(1, 3000));
      end
      if ($urandom_range(4999) == 0) st_adm_active = !st_adm_active;
      span = $urandom_range(99) < 3 ? 400 : 12;
      used = used + $signed($urandom_range(2 * span)) - $signed(span);
      if (used < 0) used = 0;
      if (used > 8192) used = 8192;
      bm_adm_used = page_count_t'(used);
      if ($urandom_range(99) < 5) begin
        st_adm_free_slots = slot_count_t'($urandom_range(32));
      end
      if ($urandom_range(99) < 3) st_adm_drainable = !st_adm_drainable;
      if ($urandom_range(99) < 10) wm_adm_passed = link_mask_t'($urandom());
      if ($urandom_range(99) < 4) begin
        rtr_adm_waiting = ($urandom_range(2) == 0) ? link_mask_t'(1 << $urandom_range(23)) : '0;
      end
      if ($urandom_range(99) < 2) rtr_adm_armed_hold = link_mask_t'($urandom());
      if ($urandom_range(999) < 5) wm_adm_dead = link_mask_t'(1 << $urandom_range(23));
      if ($urandom_range(999) < 5) wm_adm_dead = '0;
      if ($urandom_range(99) < 20) begin
        int unsigned link = $urandom_range(NumLinks - 1);
        int unsigned level = int'(rx_adm_level[link]);
        if ($urandom_range(99) < 2) level = $urandom_range(RxFifoDepth);
        else if ($urandom_range(99) < 45 && level < RxFifoDepth) level++;
        else if (level > 0) level--;
        rx_adm_level[link] = RxLevelW'(level);
      end
      if ($urandom_range(999) < 3) st_adm_drop_ahead = !st_adm_drop_ahead;
      st_adm_truncated = $urandom_range(99) < 2;
      st_adm_forced = $urandom_range(99) < 2;

      // Reset in the middle of traffic, between edges
      if (count == RandomCycles / 2) begin
        $display("[%0d] reset in mid-traffic", edge_count);
        #(ClockPeriod / 4);
        rst_n = 1'b0;
        #(ClockPeriod / 8);
        expect_equal("fe_hold at reset", fe_hold, {NumLinks{1'b1}});
        wait_cycles(3);
        rst_n = 1'b1;
      end
    end
    st_adm_truncated = 1'b0;
    st_adm_forced = 1'b0;
    rtr_adm_waiting = '0;
    st_adm_drop_ahead = 1'b0;
  endtask

  `include "bw_tb_reset.svh"

  initial begin
    if (!$value$plusargs("TEST_NAME=%s", test_name)) test_name = "tb_admission";
    errors = 0;
    checks = 0;
    edge_count = 0;
    overload_entries = 0;
    hold_cycles = 0;
    exempt_cycles = 0;
    force_cycles = 0;
    slot_overloads = 0;
    wait_holds = 0;
    drop_holds = 0;
    low_page_refusals = 0;
    unmasked_holds = 0;
    kept_holds = 0;
    kept_releases = 0;
    long_wait_holds = 0;
    dead_wait_holds = 0;
    crowded_reports = 0;
    armed_wait_holds = 0;
    full_wait_overloads = 0;
    model_reset();
    idle_inputs();

    start_reset();

    test_reset_hold();
    test_hysteresis();
    test_slot_reserve();
    test_exemption();
    test_caught_up();
    test_unmasked_links();
    test_receiver_level();
    test_long_wait();
    test_dead_wait();
    test_crowded_report();
    test_armed_hold();
    test_full_wait();
    test_force_pages();
    test_epoch_change();
    test_events();
    apply_reset();

    $display("[%0d] random inputs for %0d cycles", edge_count, RandomCycles);
    random_inputs();
    wait_cycles(10);

    $display("overload entries %0d, hold cycles %0d, exempt cycles %0d, force cycles %0d", overload_entries,
             hold_cycles, exempt_cycles, force_cycles);
    $display("cycles held by waiting links %0d, by dropped hits %0d, forced closes refused below LOW %0d",
             wait_holds, drop_holds, low_page_refusals);
    $display("cycles with links held outside the newest slice's mask %0d", unmasked_holds);
    $display("cycles with links kept held by their receiver level %0d, releases at 12 entries %0d",
             kept_holds, kept_releases);
    $display("rises of links held by a wait alone %0d, of them dead %0d", long_wait_holds,
             dead_wait_holds);
    $display("cycles with crowded live links reported to the router %0d", crowded_reports);
    $display("rises of links held by a wait under TRUNCATE for an armed HOLD set %0d",
             armed_wait_holds);
    $display("overload entries from a waiting link's full receiver alone %0d", full_wait_overloads);
    if (overload_entries < 10 || hold_cycles == 0 || exempt_cycles == 0 || force_cycles == 0 ||
        slot_overloads == 0 || wait_holds == 0 || drop_holds == 0 || low_page_refusals == 0 ||
        unmasked_holds == 0 || kept_holds == 0 || kept_releases == 0 || long_wait_holds == 0 ||
        dead_wait_holds == 0 || crowded_reports == 0 || armed_wait_holds == 0 ||
        full_wait_overloads == 0) begin
      fail("random traffic missed a case");
    end
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0 && bw_sva_pkg::failures == 0) begin
      $display("TEST PASSED: %s", test_name);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %s", test_name);
    end
  end

  // Stop a hung run
  initial begin
    #(ClockPeriod * (RandomCycles + 20_000));
    $fatal(1, "TEST FAILED: %s (watchdog)", test_name);
  end

endmodule
