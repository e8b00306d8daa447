// Slide requests for links a commit adds back or removes

module tb_router_addback;
  import bw_pkg::*;
  import router_model_pkg::*;

  localparam int unsigned SliceTicks = 256;
  localparam longint unsigned BaseTime = 64'h1_0000;
  localparam slice_id_t TargetId = 32'd4;
  localparam int unsigned SlideLatency = 8;
  localparam int unsigned QuietCycles = 40;

  // Links 5 and 6 are out of the current mask and back in the armed one, link 8 is in neither
  localparam link_mask_t CurrentMask = 24'hFF_FE9F;
  localparam link_mask_t ArmedMask = 24'hFF_FEFF;

  // A second commit removes links 11 and 12, and a third adds link 12 back far ahead
  localparam slice_id_t RemoveTargetId = 32'd6;
  localparam link_mask_t RemovedMask = 24'hFF_E7FF;
  localparam slice_id_t FarTargetId = 32'd200;
  localparam link_mask_t AddBackMask = 24'hFF_F7FF;
  localparam int unsigned SearchCycles = 400;

  // Router model with the armed commit's mask, as Hit outcomes gives it for an item beyond the
  // window
  class addback_model extends router_window_model;
    bit armed;
    bit armed_hold;
    longint unsigned armed_start;
    link_mask_t armed_mask;

    function link_mask_t own_mask(longint unsigned tick_time);
      return (armed && tick_time >= armed_start) ? armed_mask : next_mask;
    endfunction

    function class_result_t classify(longint unsigned tick_time, int link);
      class_result_t result;
      if (started && running && tick_time >= last_end &&
          !(newest_valid[link] && tick_time < newest_start[link])) begin
        result.slot = '0;
        result.tick = 0;
        result.outcome = (own_mask(tick_time) [link] || union_mask() [link]) ? CLASS_WAIT :
            CLASS_MASKED;
        return result;
      end
      return super.classify(tick_time, link);
    endfunction

    // Once the target search has ended, every waiting item asks for a slide
    function bit slides(longint unsigned tick_time, int link);
      return classify(tick_time, link).outcome == CLASS_WAIT;
    endfunction

    // A link counts as waiting by the next slice's mask, an open slice's mask or the armed mask
    function link_mask_t counted_mask();
      return next_mask | union_mask() | (armed ? armed_mask : '0);
    endfunction
  endclass

  logic clk;
  logic rst_n;
  logic [NumLinks-1:0] rx_rtr_valid;
  logic [NumLinks-1:0] rtr_rx_ready;
  rx_item_t [NumLinks-1:0] rx_rtr_item;
  logic [NumLinks-1:0] rx_rtr_overflow;
  logic st_rtr_open_valid;
  logic rtr_st_open_ready;
  win_open_t st_rtr_open;
  logic st_rtr_close_valid;
  logic rtr_st_close_ready;
  slot_t st_rtr_close_slot;
  link_mask_t st_rtr_next_mask;
  logic st_rtr_started;
  logic st_rtr_running;
  tick_time_t st_rtr_run_start_time;
  window_tag_t st_rtr_window_tag;
  logic rtr_st_beyond;
  logic rtr_st_far;
  window_tag_t rtr_st_beyond_tag;
  logic cfg_st_arm_valid;
  slice_id_t cfg_st_arm_target;
  policy_e cfg_st_arm_policy;
  logic st_cfg_arm_done;
  logic st_cfg_arm_accepted;
  link_mask_t st_rtr_armed_mask;
  link_mask_t rtr_adm_waiting;
  link_mask_t rtr_adm_armed_hold;
  link_mask_t adm_rtr_crowded = '0;
  logic rtr_st_depth_hold;
  logic st_rtr_drop_waiting;
  logic rtr_st_drop_busy;
  logic rtr_st_drop_valid;
  tick_time_t rtr_st_drop_time;
  logic [1:0] rtr_pa_valid;
  rtr_item_t [1:0] rtr_pa_item;
  logic pa_rtr_ready;
  logic [1:0] rtr_wm_valid;
  link_time_t [1:0] rtr_wm_time;
  link_mask_t rtr_wm_pending;
  logic [1:0] rtr_mon_valid;
  hit_event_t [1:0] rtr_mon_event;

  bw_hit_router u_router (.*);

  addback_model model;
  int errors = 0;
  int checks = 0;
  int beyond_cycles = 0;
  string test_name;

  // Items seen leaving the router, per link
  int unsigned placed_count[NumLinks];
  slot_t placed_slot[NumLinks];
  tick_t placed_tick[NumLinks];
  int unsigned masked_count[NumLinks];
  int unsigned truncated_count[NumLinks];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s: %s", test_name, message);
    end
  endfunction

  // Record what the router hands on
  always @(posedge clk) begin
    if (rst_n) begin
      if (rtr_st_beyond) beyond_cycles++;
      for (int lane = 0; lane < 2; lane++) begin
        if (rtr_pa_valid[lane] && pa_rtr_ready && rtr_pa_item[lane].kind == RTR_HIT) begin
          placed_count[rtr_pa_item[lane].link]++;
          placed_slot[rtr_pa_item[lane].link] = rtr_pa_item[lane].slot;
          placed_tick[rtr_pa_item[lane].link] = rtr_pa_item[lane].tick;
        end
        if (rtr_mon_valid[lane] && rtr_mon_event[lane].outcome == DROP_MASKED) begin
          masked_count[rtr_mon_event[lane].link]++;
        end
        if (rtr_mon_valid[lane] && rtr_mon_event[lane].outcome == DROP_TRUNCATED) begin
          truncated_count[rtr_mon_event[lane].link]++;
        end
      end
    end
  end

  // Offer one hit on a link for one handshake
  task automatic send_hit(int link, longint unsigned tick_time);
    rx_rtr_item[link].kind <= ITEM_HIT;
    rx_rtr_item[link].tick_time <= TimeW'(tick_time);
    rx_rtr_item[link].payload <= payload_t'(link);
    rx_rtr_valid[link] <= 1'b1;
    do @(posedge clk); while (!rtr_rx_ready[link]);
    rx_rtr_valid[link] <= 1'b0;
  endtask

  // Open a slice, moving the window tag as the slice table does
  task automatic open_slice(slice_id_t slice_id, link_mask_t mask);
    model_slice_t slice;
    slice.slice_id = slice_id;
    slice.slot = slot_t'(slice_id);
    slice.start = BaseTime + SliceTicks * slice_id;
    slice.ticks = SliceTicks;
    slice.link_mask = mask;
    slice.truncated = 1'b0;
    st_rtr_open_valid <= 1'b1;
    st_rtr_open.slot <= slice.slot;
    st_rtr_open.slice_id <= slice_id;
    st_rtr_open.start <= TimeW'(slice.start);
    st_rtr_open.ticks <= slice_ticks_t'(SliceTicks);
    st_rtr_open.link_mask <= mask;
    st_rtr_open.truncated <= 1'b0;
    do @(posedge clk); while (!rtr_st_open_ready);
    st_rtr_open_valid <= 1'b0;
    st_rtr_window_tag <= st_rtr_window_tag + 1'b1;
    model.open(slice);
    repeat (2) @(posedge clk);
  endtask

  task automatic close_oldest();
    model_slice_t slice;
    slice = model.close_oldest();
    st_rtr_close_valid <= 1'b1;
    st_rtr_close_slot  <= slice.slot;
    do @(posedge clk); while (!rtr_st_close_ready);
    st_rtr_close_valid <= 1'b0;
    st_rtr_window_tag  <= st_rtr_window_tag + 1'b1;
    repeat (4) @(posedge clk);
  endtask

  task automatic set_next_mask(link_mask_t mask);
    st_rtr_next_mask  <= mask;
    st_rtr_window_tag <= st_rtr_window_tag + 1'b1;
    model.next_mask = mask;
    repeat (2) @(posedge clk);
  endtask

  // Arm a commit for the target slice as the slice table answers it, two cycles after the request
  task automatic arm_commit(slice_id_t target, link_mask_t mask, policy_e policy = POLICY_HOLD);
    cfg_st_arm_valid  <= 1'b1;
    cfg_st_arm_target <= target;
    cfg_st_arm_policy <= policy;
    @(posedge clk);
    cfg_st_arm_valid <= 1'b0;
    @(posedge clk);
    st_cfg_arm_done <= 1'b1;
    st_cfg_arm_accepted <= 1'b1;
    st_rtr_armed_mask <= mask;
    @(posedge clk);
    st_cfg_arm_done <= 1'b0;
    st_cfg_arm_accepted <= 1'b0;
    model.armed = 1;
    model.armed_hold = policy == POLICY_HOLD;
    model.armed_start = BaseTime + SliceTicks * target;
    model.armed_mask = mask;
  endtask

  // Admission gets every link while a HOLD set is armed, and no link otherwise
  task automatic check_armed_hold(string name);
    link_mask_t expected;
    expected = (model.armed && model.armed_hold) ? '1 : '0;
    check(rtr_adm_armed_hold == expected, $sformatf(
          "%s: armed HOLD links %06h, expected %06h", name, rtr_adm_armed_hold, expected));
  endtask

  // Run the drop state for a while, and check which waiting heads were dropped as TRUNCATED. A
  // head whose slice may open with an armed HOLD set is never dropped and keeps waiting.
  task automatic drop_case(string name, link_mask_t dropped, link_mask_t kept);
    int unsigned truncated_before[NumLinks];
    $display("case: %s, drop state with links %06h to drop and %06h to keep", name, dropped,
             kept);
    foreach (truncated_before[link]) truncated_before[link] = truncated_count[link];
    st_rtr_drop_waiting <= 1'b1;
    repeat (QuietCycles) @(posedge clk);
    st_rtr_drop_waiting <= 1'b0;
    repeat (SlideLatency) @(posedge clk);
    for (int link = 0; link < NumLinks; link++) begin
      if (dropped[link]) begin
        check(truncated_count[link] == truncated_before[link] + 1, $sformatf(
              "%s: link %0d head dropped %0d times, expected once", name, link,
              truncated_count[link] - truncated_before[link]));
      end else begin
        check(truncated_count[link] == truncated_before[link], $sformatf(
              "%s: link %0d head dropped", name, link));
      end
      if (kept[link]) begin
        check(rtr_adm_waiting[link], $sformatf("%s: kept link %0d no longer waits", name, link));
      end
    end
  endtask

  // The target opens with the armed mask, which becomes the next slice's
  task automatic open_target(slice_id_t target, link_mask_t mask);
    open_slice(target, mask);
    st_rtr_armed_mask <= '0;
    model.armed = 0;
    set_next_mask(mask);
  endtask

  // Count the cycles a slide is asked for against the current window view
  task automatic count_slides(int unsigned cycles, output int unsigned raised);
    raised = 0;
    repeat (cycles) begin
      @(posedge clk);
      if (rtr_st_beyond && rtr_st_beyond_tag == st_rtr_window_tag) raised++;
      if (model.armed) check(!rtr_st_far, "far slide asked with a commit armed");
    end
  endtask

  // Send a hit beyond the window and check the slide request and its outcome against the model
  task automatic beyond_case(string name, int link, longint unsigned tick_time);
    bit expect_slide;
    class_e expected;
    int unsigned raised;
    int unsigned masked_before;
    expected = model.classify(tick_time, link).outcome;
    expect_slide = model.slides(tick_time, link);
    $display("case: %s, link %0d at slice start + %0d, expected %s, slide %0d", name, link,
             tick_time - BaseTime, expected.name(), expect_slide);
    masked_before = masked_count[link];
    raised = 0;
    send_hit(link, tick_time);
    repeat (SlideLatency + QuietCycles) begin
      @(posedge clk);
      if (rtr_st_beyond && rtr_st_beyond_tag == st_rtr_window_tag) raised++;

      // Slices up to an armed target may open with another length, so no far slide is asked
      if (model.armed) check(!rtr_st_far, $sformatf("%s: far slide asked with a commit armed", name));
    end
    if (expect_slide) begin
      check(raised >= QuietCycles, $sformatf(
            "%s: slide asked in %0d of %0d cycles", name, raised, QuietCycles));
    end else begin
      check(raised == 0, $sformatf("%s: slide asked in %0d cycles, expected none", name, raised));
    end
    if (expected == CLASS_MASKED) begin
      check(masked_count[link] == masked_before + 1, $sformatf("%s: not counted MASKED", name));
    end else begin
      check(masked_count[link] == masked_before, $sformatf("%s: counted MASKED", name));
    end

    // The item was found beyond the window, so the link waits by whichever mask holds it
    check(rtr_adm_waiting[link] == model.counted_mask() [link], $sformatf(
          "%s: waiting flag %0d, expected %0d",
          name,
          rtr_adm_waiting[link],
          model.counted_mask() [link]
          ));

    check_armed_hold(name);
  endtask

  initial begin
    if (!$value$plusargs("TEST_NAME=%s", test_name)) test_name = "tb_router_addback";
    model = new();
    rst_n = 1'b0;
    rx_rtr_valid = '0;
    rx_rtr_item = '0;
    rx_rtr_overflow = '0;
    st_rtr_open_valid = 1'b0;
    st_rtr_open = '0;
    st_rtr_close_valid = 1'b0;
    st_rtr_close_slot = '0;
    st_rtr_next_mask = CurrentMask;
    st_rtr_started = 1'b0;
    st_rtr_running = 1'b0;
    st_rtr_run_start_time = TimeW'(BaseTime);
    st_rtr_window_tag = '0;
    st_rtr_drop_waiting = 1'b0;
    cfg_st_arm_valid = 1'b0;
    cfg_st_arm_target = '0;
    cfg_st_arm_policy = POLICY_HOLD;
    st_cfg_arm_done = 1'b0;
    st_cfg_arm_accepted = 1'b0;
    st_rtr_armed_mask = '0;
    pa_rtr_ready = 1'b1;
    foreach (placed_count[link]) begin
      placed_count[link] = 0;
      masked_count[link] = 0;
      truncated_count[link] = 0;
    end
    model.next_mask = CurrentMask;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Run with slices 0 and 1 open, and a commit for slice 4 that adds links 5 and 6 back
    st_rtr_started <= 1'b1;
    st_rtr_running <= 1'b1;
    model.start_run(BaseTime);
    repeat (4) @(posedge clk);
    open_slice(0, CurrentMask);
    open_slice(1, CurrentMask);
    arm_commit(TargetId, ArmedMask);
    repeat (20) @(posedge clk);

    // Items the armed mask does not save, and a link of both masks as a reference
    beyond_case("link in neither mask, beyond the target start", 8,
                BaseTime + SliceTicks * TargetId + 40);
    beyond_case("added link, before the target", 6, BaseTime + SliceTicks * 2 + 88);
    // The added link is the only item beyond the window here, so it alone must ask
    beyond_case("added link, at the target start", 5, BaseTime + SliceTicks * TargetId);
    beyond_case("link of both masks, after the target start", 9,
                BaseTime + SliceTicks * TargetId + 9);

    // In the drop state a head before the target is dropped, and the heads of links 5 and 9 in
    // the slices of the HOLD set keep waiting
    beyond_case("link of both masks, before the target, to drop", 16,
                BaseTime + SliceTicks * 3 + 2);
    drop_case("heads before, at and after a HOLD target", 24'h01_0000, 24'h00_0220);
    beyond_case("link of both masks, before the target", 7, BaseTime + SliceTicks * 3 + 5);

    // Slide to slice 3, which places the link 7 hit, while links 5 and 9 keep asking
    close_oldest();
    open_slice(2, CurrentMask);
    close_oldest();
    open_slice(3, CurrentMask);
    repeat (10) @(posedge clk);
    check(placed_count[7] == 1, "link 7 hit not placed once slice 3 opened");
    check(placed_count[5] == 0 && placed_count[9] == 0, "a hit placed before the target opened");
    beyond_cycles = 0;
    repeat (QuietCycles) @(posedge clk);
    check(beyond_cycles == QuietCycles, $sformatf(
          "slide asked in %0d of %0d cycles before the target opened", beyond_cycles, QuietCycles));

    // The slide opens the target, and the waiting hit is placed there
    close_oldest();
    open_target(TargetId, ArmedMask);
    repeat (10) @(posedge clk);
    check(placed_count[5] == 1 && placed_slot[5] == slot_t'(TargetId) && placed_tick[5] == 0,
          $sformatf(
          "added link: %0d placed, slot %0d tick %0d, expected 1 in slot %0d tick 0",
          placed_count[5],
          placed_slot[5],
          placed_tick[5],
          TargetId
          ));
    check(placed_count[9] == 1 && placed_tick[9] == 9, "link 9 hit not placed in the target");
    check(placed_count[6] == 0 && placed_count[8] == 0, "a masked hit was placed");
    beyond_cycles = 0;
    repeat (QuietCycles) @(posedge clk);
    check(beyond_cycles == 0, "slide asked with nothing beyond the window");

    // Remove links 11 and 12 from slice 6 on under TRUNCATE. A head of slice 6 waits, and is not
    // flagged for the wait rule of HOLD.
    arm_commit(RemoveTargetId, RemovedMask, POLICY_TRUNCATE);
    repeat (20) @(posedge clk);
    beyond_case("link of both masks, in the target of a TRUNCATE commit", 14,
                BaseTime + SliceTicks * RemoveTargetId + 17);
    drop_case("head in the target of a TRUNCATE commit", 24'h00_4000, '0);

    // Slide until only slice 5 still has links 11 and 12
    close_oldest();
    open_slice(5, ArmedMask);
    close_oldest();
    open_target(RemoveTargetId, RemovedMask);
    repeat (10) @(posedge clk);

    // The removed link waits by the open slice's mask alone, and must still ask, or the window
    // stalls once every other link of the open slices is dead
    beyond_case("removed link, in an open slice's mask only", 11,
                BaseTime + SliceTicks * (RemoveTargetId + 1) + 3);

    // Its hit falls in slice 7, which does not have the link
    begin
      automatic int unsigned masked_before = masked_count[11];
      int unsigned raised;
      open_slice(7, RemovedMask);
      repeat (10) @(posedge clk);
      check(masked_count[11] == masked_before + 1, "removed link's hit not MASKED in slice 7");
      count_slides(QuietCycles, raised);
      check(raised == 0, "slide asked once the removed link's hit left");
    end

    // A commit far ahead adds link 12 back. While the target search runs, the head is undecided,
    // and it still asks because slice 5 has the link.
    begin
      automatic int unsigned masked_before = masked_count[12];
      int unsigned raised;
      automatic longint unsigned tick_time = BaseTime + SliceTicks * (FarTargetId - 50) + 1;
      $display("case: undecided head of a removed link added back, slide 1");
      arm_commit(FarTargetId, AddBackMask);
      send_hit(12, tick_time);

      // Link 13 is in both masks and far beyond the window, so only the armed commit keeps the
      // router from asking for a far slide
      send_hit(13, tick_time + 7);
      count_slides(SlideLatency + QuietCycles, raised);
      check(raised >= QuietCycles, $sformatf(
            "undecided head: slide asked in %0d of %0d cycles", raised, QuietCycles));
      check(rtr_adm_waiting[12] == 1'b1, "undecided head: link 12 not counted waiting");
      check_armed_hold("undecided head");
      check(placed_count[12] == 0 && masked_count[12] == masked_before,
            "undecided head left the router");

      // During the search neither the undecided head nor the decided head of link 13 past the
      // slice the search has reached is dropped
      drop_case("heads during the target search", '0, 24'h00_3000);

      // Once the search ends the hit lies before the target, and still waits by slice 5's mask
      repeat (SearchCycles) @(posedge clk);
      check(model.classify(tick_time, 12).outcome == CLASS_WAIT, "model: link 12 does not wait");
      count_slides(QuietCycles, raised);
      check(raised == QuietCycles, $sformatf(
            "judged head: slide asked in %0d of %0d cycles", raised, QuietCycles));
      check(rtr_adm_waiting[12] == model.counted_mask() [12], "judged head: waiting flag");
      check_armed_hold("judged head before the target");
      check(placed_count[12] == 0 && masked_count[12] == masked_before,
            "judged head left the router");
    end

    // A head at the far target's start waits for a slice that opens under HOLD, and is kept in
    // the drop state, while the heads of links 12 and 13 before the target are dropped
    beyond_case("link of both masks, at the start of a far HOLD target", 15,
                BaseTime + SliceTicks * FarTargetId);
    drop_case("heads before and at a far HOLD target", 24'h00_3000, 24'h00_8000);

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0 && bw_sva_pkg::failures == 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $error("TEST FAILED: %s", test_name);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #100_000;
    $fatal(1, "TEST FAILED: %s (watchdog)", test_name);
  end

endmodule
