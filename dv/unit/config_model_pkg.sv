// Register and validation reference model

package config_model_pkg;

  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO,
    ACCESS_W1C,
    ACCESS_CLEAR
  } access_e;

  typedef struct {
    string name;
    int unsigned addr;
    access_e access;
    int unsigned reset;
    int unsigned mask;
  } reg_entry_t;

  typedef struct {
    int unsigned slice_ticks;
    int unsigned window;
    int unsigned link_mask;
    int unsigned mode;
    int unsigned trigger_before;
    int unsigned trigger_after;
    int unsigned uplinks;
    int unsigned policy;
    int unsigned high;
    int unsigned low;
    int unsigned trigger_latency;
  } stage_t;

  // Fill the register map as the user guide gives it
  function automatic void register_table(ref reg_entry_t table_out[$]);
    table_out = {};
    table_out.push_back('{"ID", 'h000, ACCESS_RO, 'h4257_5453, 0});
    table_out.push_back('{"VERSION", 'h004, ACCESS_RO, 'h0001_0000, 0});
    table_out.push_back('{"CONTROL", 'h008, ACCESS_WO, 0, 0});
    table_out.push_back('{"STATUS", 'h00C, ACCESS_RO, 0, 0});
    table_out.push_back('{"START_TIME_LO", 'h010, ACCESS_RW, 0, 'hFFFF_FFFF});
    table_out.push_back('{"START_TIME_HI", 'h014, ACCESS_RW, 0, 'h0000_FFFF});
    table_out.push_back('{"FIRST_SLICE_ID", 'h018, ACCESS_RW, 0, 'hFFFF_FFFF});
    table_out.push_back('{"LINK_TIMEOUT", 'h01C, ACCESS_RW, 120000, 'hFFFF_FFFF});
    table_out.push_back('{"TRIGGER_LATENCY", 'h020, ACCESS_RW, 2000, 'h0000_FFFF});
    table_out.push_back('{"STAGE_SLICE_TICKS", 'h040, ACCESS_RW, 256, 'h0000_1FFF});
    table_out.push_back('{"STAGE_WINDOW", 'h044, ACCESS_RW, 8, 'h0000_001F});
    table_out.push_back('{"STAGE_LINK_MASK", 'h048, ACCESS_RW, 'hFF_FFFF, 'h00FF_FFFF});
    table_out.push_back('{"STAGE_MODE", 'h04C, ACCESS_RW, 0, 'h0000_0001});
    table_out.push_back('{"STAGE_TRIGGER", 'h050, ACCESS_RW, 0, 'h03FF_03FF});
    table_out.push_back('{"STAGE_UPLINKS", 'h054, ACCESS_RW, 4, 'h0000_0007});
    table_out.push_back('{"STAGE_POLICY", 'h058, ACCESS_RW, 0, 'h0000_0001});
    table_out.push_back('{"STAGE_HIGH", 'h05C, ACCESS_RW, 6144, 'h0000_3FFF});
    table_out.push_back('{"STAGE_LOW", 'h060, ACCESS_RW, 4096, 'h0000_3FFF});
    table_out.push_back('{"COMMIT", 'h070, ACCESS_WO, 0, 0});
    table_out.push_back('{"COMMIT_STATUS", 'h074, ACCESS_RO, 0, 0});
    table_out.push_back('{"EPOCH", 'h078, ACCESS_RO, 0, 0});
    table_out.push_back('{"NEWEST_SLICE", 'h07C, ACCESS_RO, 0, 0});
    table_out.push_back('{"PAGES_USED", 'h080, ACCESS_RO, 0, 0});
    table_out.push_back('{"PAGES_FREE", 'h084, ACCESS_RO, 8192, 0});
    table_out.push_back('{"PAGES_LOST", 'h088, ACCESS_RO, 0, 0});
    table_out.push_back('{"PAGES_PEAK", 'h08C, ACCESS_CLEAR, 0, 0});
    table_out.push_back('{"DEAD_LINKS", 'h090, ACCESS_RO, 0, 0});
    table_out.push_back('{"HOLD_LINKS", 'h094, ACCESS_RO, 0, 0});
    table_out.push_back('{"LINK_SELECT", 'h100, ACCESS_RW, 0, 'h0000_001F});
    table_out.push_back('{"SNAP_PLACED", 'h104, ACCESS_RO, 0, 0});
    table_out.push_back('{"SNAP_STALE", 'h108, ACCESS_RO, 0, 0});
    table_out.push_back('{"SNAP_MASKED", 'h10C, ACCESS_RO, 0, 0});
    table_out.push_back('{"SNAP_TRUNCATED", 'h110, ACCESS_RO, 0, 0});
    table_out.push_back('{"SNAP_PRERUN", 'h114, ACCESS_RO, 0, 0});
    table_out.push_back('{"SNAP_TIMEOUTS", 'h118, ACCESS_RO, 0, 0});
    table_out.push_back('{"SNAP_FRAMES", 'h11C, ACCESS_RO, 0, 0});
    table_out.push_back('{"SNAP_HITS", 'h120, ACCESS_RO, 0, 0});
    table_out.push_back('{"SNAP_CRC_ERRORS", 'h124, ACCESS_RO, 0, 0});
    table_out.push_back('{"SNAP_FRAMING_ERRORS", 'h128, ACCESS_RO, 0, 0});
    table_out.push_back('{"SNAP_LOCK_LOSSES", 'h12C, ACCESS_RO, 0, 0});
    table_out.push_back('{"SNAP_TIMESTAMP_ERRORS", 'h130, ACCESS_RO, 0, 0});
    table_out.push_back('{"SNAP_OVERFLOWS", 'h134, ACCESS_RO, 0, 0});
    table_out.push_back('{"SNAP_STATUS", 'h138, ACCESS_RO, 0, 0});
    for (int bin = 0; bin < 16; bin++) begin
      table_out.push_back('{$sformatf("HIST%0d", bin), 'h140 + 4 * bin, ACCESS_RO, 0, 0});
    end
    table_out.push_back('{"HIST_CLEAR", 'h180, ACCESS_WO, 0, 0});
    table_out.push_back('{"WORST_LATENCY", 'h184, ACCESS_CLEAR, 0, 0});
    table_out.push_back('{"ECC_CORRECTED", 'h188, ACCESS_RO, 0, 0});
    table_out.push_back('{"ECC_UNCORRECTABLE", 'h18C, ACCESS_RO, 0, 0});
    table_out.push_back('{"ECC_LAST_PAGE", 'h190, ACCESS_RO, 0, 0});
    table_out.push_back('{"IRQ_STATUS", 'h1A0, ACCESS_W1C, 0, 'h0000_07FF});
    table_out.push_back('{"IRQ_ENABLE", 'h1A4, ACCESS_RW, 0, 'h0000_07FF});
    table_out.push_back('{"IRQ_PENDING", 'h1A8, ACCESS_RO, 0, 0});
    table_out.push_back('{"OVERLOAD_ENTRIES", 'h1C0, ACCESS_RO, 0, 0});
    table_out.push_back('{"HOLD_CYCLES", 'h1C4, ACCESS_RO, 0, 0});
    table_out.push_back('{"SLICES_TRUNCATED", 'h1C8, ACCESS_RO, 0, 0});
    table_out.push_back('{"FORCED_CLOSES", 'h1CC, ACCESS_RO, 0, 0});
    table_out.push_back('{"TRIG_ACCEPTED", 'h1D0, ACCESS_RO, 0, 0});
    table_out.push_back('{"TRIG_LATE", 'h1D4, ACCESS_RO, 0, 0});
    table_out.push_back('{"TRIG_OVERFLOWED", 'h1D8, ACCESS_RO, 0, 0});
    table_out.push_back('{"TRIG_IGNORED", 'h1DC, ACCESS_RO, 0, 0});
  endfunction

  // Validation arithmetic, kept in a class so that simulators do not inline it
  class config_model;

    static function int unsigned count_links(int unsigned mask);
      int unsigned count = 0;
      for (int link = 0; link < 24; link++) begin
        count += (mask >> link) & 1;
      end
      return count;
    endfunction

    static function int unsigned window_pages(stage_t stage);
      return stage.window * count_links(stage.link_mask) * (stage.slice_ticks / 16 + 1);
    endfunction

    static function int unsigned boundaries(stage_t stage);
      int unsigned crossed = 1;
      for (int k = 1; k * stage.slice_ticks <= 79; k++) begin
        crossed++;
      end
      return crossed;
    endfunction

    // Hold headroom of check 4: a 128-entry receiver buffer (8 pages), 80 ticks
    // of hits after a hold (5 pages) and the slice boundaries they can cross
    static function int unsigned hold_headroom(stage_t stage);
      return count_links(stage.link_mask) * (8 + 5 + boundaries(stage) + 1);
    endfunction

    static function int unsigned held_slices(stage_t stage);
      int unsigned span = stage.trigger_latency + stage.trigger_before + stage.trigger_after;
      return span / stage.slice_ticks + 2;
    endfunction

    // Find the reason code of a staged set before the slice table answers
    static function int unsigned expected_reason(stage_t stage);
      int unsigned links = count_links(stage.link_mask);
      int unsigned slice_pages;
      int unsigned held;
      if (stage.slice_ticks < 16 || stage.slice_ticks > 4096 || stage.window < 1 ||
          stage.window > 16 || stage.link_mask == 0 || !(stage.uplinks inside {2, 4}) ||
          stage.high > 8192 || stage.low < 1) begin
        return 1;
      end
      slice_pages = stage.slice_ticks / 16 + 1;
      if (window_pages(stage) + 16 >= stage.low) begin
        return 2;
      end
      if (stage.low >= stage.high) begin
        return 3;
      end
      if (stage.high + hold_headroom(stage) + 16 > 8192) begin
        return 4;
      end
      held = (stage.mode != 0) ? held_slices(stage) : 0;
      if (stage.window + stage.uplinks + held > 32) begin
        return 5;
      end
      if (stage.mode != 0 && window_pages(stage) + links * slice_pages * held + 16 >= stage.low) begin
        return 9;
      end
      return 0;
    endfunction

    // Slices that can open while a front end reacts to hold, plus one
    static function int unsigned slot_reserve(stage_t stage);
      return (80 + stage.slice_ticks - 1) / stage.slice_ticks + 1;
    endfunction

    // Tell whether a commit that validated is refused as too near its target
    static function bit target_near(stage_t current, stage_t staged, int unsigned target,
                                    int unsigned newest, bit running);
      int unsigned distance = target - newest;
      if (!running || (staged.link_mask & ~current.link_mask & 'hFF_FFFF) == 0) begin
        return 1'b0;
      end
      return distance != 0 && distance <= slot_reserve(current);
    endfunction

    // Find the largest HIGH that passes the headroom check
    static function int unsigned headroom_high(stage_t stage);
      return 8192 - hold_headroom(stage) - 16;
    endfunction
  endclass

endpackage
