// Router and page assembly testbench

module tb_router;
  import bw_pkg::*;
  import router_model_pkg::*;

  localparam int unsigned PoolPages = NumPages;
  localparam int unsigned ReadyDepth = ReadyQueueDepth;
  localparam int unsigned CooldownCycles = 1;
  localparam int unsigned QuietCycles = 8;
  localparam int unsigned WaitSettleCycles = 8;

  // Link held far behind the window in random traffic, left out of the watermark as if dead
  localparam int SlowLink = 1;

  logic clk;
  logic rst_n;

  // Router ports
  logic [NumLinks-1:0] rx_rtr_valid;
  logic [NumLinks-1:0] rtr_rx_ready;
  rx_item_t [NumLinks-1:0] rx_rtr_item;
  logic [NumLinks-1:0] rx_rtr_overflow;
  link_mask_t rtr_adm_waiting;
  link_mask_t rtr_adm_armed_hold;
  link_mask_t adm_rtr_crowded;
  logic rtr_st_depth_hold;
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
  logic st_rtr_drop_waiting;
  logic rtr_st_drop_busy;
  logic rtr_st_drop_valid;
  tick_time_t rtr_st_drop_time;
  window_tag_t rtr_st_beyond_tag;
  logic [1:0] rtr_pa_valid;
  rtr_item_t [1:0] rtr_pa_item;
  logic pa_rtr_ready;
  logic [1:0] rtr_wm_valid;
  link_time_t [1:0] rtr_wm_time;
  link_mask_t rtr_wm_pending;
  logic [1:0] rtr_mon_valid;
  hit_event_t [1:0] rtr_mon_event;

  // Commits are not armed in this testbench
  logic cfg_st_arm_valid = 1'b0;
  slice_id_t cfg_st_arm_target = '0;
  policy_e cfg_st_arm_policy = POLICY_HOLD;
  logic st_cfg_arm_done = 1'b0;
  logic st_cfg_arm_accepted = 1'b0;
  link_mask_t st_rtr_armed_mask = '0;

  bw_hit_router u_router (
      .clk(clk),
      .rst_n(rst_n),
      .rx_rtr_valid(rx_rtr_valid),
      .rtr_rx_ready(rtr_rx_ready),
      .rx_rtr_item(rx_rtr_item),
      .rx_rtr_overflow(rx_rtr_overflow),
      .st_rtr_open_valid(st_rtr_open_valid),
      .rtr_st_open_ready(rtr_st_open_ready),
      .st_rtr_open(st_rtr_open),
      .st_rtr_close_valid(st_rtr_close_valid),
      .rtr_st_close_ready(rtr_st_close_ready),
      .st_rtr_close_slot(st_rtr_close_slot),
      .st_rtr_next_mask(st_rtr_next_mask),
      .st_rtr_started(st_rtr_started),
      .st_rtr_running(st_rtr_running),
      .st_rtr_run_start_time(st_rtr_run_start_time),
      .st_rtr_window_tag(st_rtr_window_tag),
      .rtr_st_beyond(rtr_st_beyond),
      .rtr_st_far(rtr_st_far),
      .cfg_st_arm_valid(cfg_st_arm_valid),
      .cfg_st_arm_target(cfg_st_arm_target),
      .cfg_st_arm_policy(cfg_st_arm_policy),
      .st_cfg_arm_done(st_cfg_arm_done),
      .st_cfg_arm_accepted(st_cfg_arm_accepted),
      .st_rtr_armed_mask(st_rtr_armed_mask),
      .st_rtr_drop_waiting(st_rtr_drop_waiting),
      .rtr_st_drop_busy(rtr_st_drop_busy),
      .rtr_st_drop_valid(rtr_st_drop_valid),
      .rtr_st_drop_time(rtr_st_drop_time),
      .rtr_st_beyond_tag(rtr_st_beyond_tag),
      .rtr_adm_waiting(rtr_adm_waiting),
      .rtr_adm_armed_hold(rtr_adm_armed_hold),
      .adm_rtr_crowded(adm_rtr_crowded),
      .rtr_st_depth_hold(rtr_st_depth_hold),
      .rtr_pa_valid(rtr_pa_valid),
      .rtr_pa_item(rtr_pa_item),
      .pa_rtr_ready(pa_rtr_ready),
      .rtr_wm_valid(rtr_wm_valid),
      .rtr_wm_time(rtr_wm_time),
      .rtr_wm_pending(rtr_wm_pending),
      .rtr_mon_valid(rtr_mon_valid),
      .rtr_mon_event(rtr_mon_event)
  );

  `include "bw_page_assembly_instance.svh"

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Testbench state

  typedef struct {
    rx_item_t item;
    longint unsigned sent_cycle;
  } sent_item_t;

  typedef struct {
    rtr_kind_e kind;
    slot_t slot;
    tick_t tick;
    payload_t payload;
  } expected_pa_t;

  typedef struct {
    bit is_close;
    int unsigned delay;
    win_open_t open;
  } window_cmd_t;

  typedef struct {
    longint unsigned slice_id;
    slot_t slot;
    longint unsigned start;
    int unsigned ticks;
  } table_slice_t;

  router_window_model model;

  string test_name;
  longint unsigned cycle;
  int errors;
  int checks;

  // Sources
  rx_item_t source_queue[NumLinks][$];
  sent_item_t sent_queue[NumLinks][$];
  longint unsigned last_time[NumLinks];
  int max_backlog;

  // Router expectations
  expected_pa_t expected_pa[NumLinks][$];
  slot_t close_order[$];
  slot_t applied_closes[$];
  longint unsigned wm_last[NumLinks];
  bit wm_seen[NumLinks];
  longint unsigned quiet_until;

  // Outcome counters
  int count_placed;
  int count_stale;
  int count_masked;
  int count_truncated;
  int count_prerun;
  int count_markers;
  int link_outcome[NumLinks][5];

  // Slice table model
  window_cmd_t manual_cmds[$];
  bit cmd_active;
  window_cmd_t cmd_current;
  int cooldown;
  table_slice_t table_open[$];
  bit slot_busy[NumSlots];
  longint unsigned next_slice_id;
  longint unsigned next_start;
  int unsigned slice_ticks;
  int unsigned window_depth;
  link_mask_t next_mask;
  window_tag_t window_tag;
  bit next_truncated;
  bit auto_open;
  bit auto_depth_close;
  bit auto_watermark_close;
  bit random_masks;
  int beyond_seen;
  int stopped_cycles;

  // Cycles in which the router took a close, while recording
  bit record_closes;
  longint unsigned close_cycles[$];
  bit mask_flicker;

  // Far slide requests and the depth closes they stand for
  bit far_credit;
  int far_opens_left;
  int far_seen;
  int far_closes;
  longint unsigned view_end;

  // Links reported crowded while more than 12 of their items wait in the receiver, as admission
  // control reports them under HOLD
  link_mask_t crowd_links;
  int gate_cycles;

  // Waiting hits dropped while the next slot is busy
  bit drop_waiting_on;
  int drop_reports;
  int drop_busy_cycles;
  longint unsigned drop_latest;

  // Latest dropped hit time expected from each cycle's outcome reports. A report of hits dropped
  // at the arbiter comes one cycle after their outcome reports, and a report of granted hits one
  // cycle before them.
  bit cycle_drop_seen;
  longint unsigned cycle_drop_latest;
  bit drop_report_due;
  longint unsigned drop_report_time;
  bit drop_report_early;
  longint unsigned drop_early_time;
  int drop_reports_checked;

  // Pending flags expected from the receiver valids and head registers of the cycle before, and
  // the links with no item in the receiver or in the router ahead of their watermark report
  link_mask_t pending_expected;
  link_mask_t pending_idle;
  link_mask_t pending_queued;
  int pending_cycles[NumLinks];

  // Ready queue stimulus
  bit starve;
  bit trickle;

  `include "bw_page_assembly_model.svh"

  // Write path
  int write_ready_percent;

  // Traffic
  bit traffic_on;
  longint unsigned tick_origin;
  longint unsigned skew[NumLinks];
  int marker_percent;
  longint unsigned next_frame_cycle[NumLinks];
  longint unsigned items_generated;
  longint unsigned items_sent;

  // Helpers

  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic longint unsigned now_tick();
    return tick_origin + cycle / CyclesPerTick;
  endfunction

  function automatic void push_item(int link, item_kind_e kind, longint unsigned tick_time,
                                    payload_t payload);
    rx_item_t item;
    check(tick_time >= last_time[link], $sformatf("link %0d items pushed out of time order", link));
    item.kind = kind;
    item.tick_time = TimeW'(tick_time);
    item.payload = payload;
    source_queue[link].push_back(item);
    if (tick_time > last_time[link]) last_time[link] = tick_time;
    items_generated++;
  endfunction

  // Let the next item go back in time, as after a lock loss in the receiver
  function automatic void forget_time(int link);
    last_time[link] = 0;
  endfunction

  function automatic void push_hit(int link, longint unsigned tick_time);
    push_item(link, ITEM_HIT, tick_time, payload_t'($urandom));
  endfunction

  function automatic link_mask_t random_mask();
    link_mask_t mask = '1;
    if (random_masks) begin
      for (int link = 0; link < NumLinks; link++) begin
        if ($urandom_range(99) < 6) mask[link] = 1'b0;
      end
    end
    return mask;
  endfunction

  function automatic void prepare_next_slice();
    next_mask = random_mask();
    next_truncated = random_masks && (next_slice_id % 10 == 7);
  endfunction

  function automatic int source_backlog();
    int most = 0;
    for (int link = 0; link < NumLinks; link++) begin
      if (source_queue[link].size() > most) most = source_queue[link].size();
    end
    return most;
  endfunction

  // Router output checks

  // The pending flags follow the receiver valids and the heads a cycle later. A link with items in
  // its receiver is pending, and one with no item anywhere ahead of its watermark report is not.
  task automatic check_pending();
    check(rtr_wm_pending == pending_expected, $sformatf(
          "pending links %06h, expected %06h", rtr_wm_pending, pending_expected));
    check((rtr_wm_pending & pending_idle) == '0, $sformatf(
          "pending links %06h with no item outstanding", rtr_wm_pending & pending_idle));
    check((pending_queued & ~rtr_wm_pending) == '0, $sformatf(
          "links %06h with items in the receiver not pending", pending_queued & ~rtr_wm_pending));
    for (int link = 0; link < NumLinks; link++) begin
      pending_cycles[link] = rtr_wm_pending[link] ? pending_cycles[link] + 1 : 0;
      pending_expected[link] = rx_rtr_valid[link] || u_router.u_heads.head_valid_q[link];
      pending_idle[link] = source_queue[link].size() == 0 && sent_queue[link].size() == 0;
      pending_queued[link] = rx_rtr_valid[link];
    end
  endtask

  task automatic check_router_outputs();
    bit mon_used[2];
    mon_used = '{0, 0};

    for (int lane = 0; lane < 2; lane++) begin
      if (rtr_wm_valid[lane]) begin
        int link = int'(rtr_wm_time[lane].link);
        sent_item_t sent;
        class_result_t result;
        bit found_mon;

        if (sent_queue[link].size() == 0) begin
          fail($sformatf("watermark time for link %0d with no item outstanding", link));
          continue;
        end
        sent = sent_queue[link].pop_front();
        check(sent.item.tick_time == rtr_wm_time[lane].tick_time, $sformatf(
              "link %0d watermark time %0d, expected %0d",
              link,
              rtr_wm_time[lane].tick_time,
              sent.item.tick_time
              ));
        wm_last[link] = sent.item.tick_time;
        wm_seen[link] = 1;

        result = model.classify(sent.item.tick_time, link);
        if (result.outcome == CLASS_WAIT && drop_waiting_on) begin
          result.outcome = CLASS_TRUNCATED;
          if (sent.item.kind == ITEM_HIT) begin
            if (!cycle_drop_seen || sent.item.tick_time > cycle_drop_latest) begin
              cycle_drop_latest = sent.item.tick_time;
            end
            cycle_drop_seen = 1;
          end
        end else if (result.outcome == CLASS_WAIT) begin
          if (cycle >= quiet_until) begin
            fail($sformatf(
                 "link %0d item at %0d left classify while beyond the window",
                 link,
                 sent.item.tick_time
                 ));
          end
          result.outcome = CLASS_MASKED;
        end

        found_mon = 0;
        for (int mon = 0; mon < 2; mon++) begin
          if (rtr_mon_valid[mon] && !mon_used[mon] && int'(rtr_mon_event[mon].link) == link) begin
            found_mon = 1;
            mon_used[mon] = 1;
            if (sent.item.kind == ITEM_HIT) begin
              check(rtr_mon_event[mon].outcome == class_to_drop(result.outcome), $sformatf(
                    "link %0d hit at %0d dropped as %s, expected %s",
                    link,
                    sent.item.tick_time,
                    rtr_mon_event[mon].outcome.name(),
                    result.outcome.name()
                    ));
            end else begin
              fail($sformatf("link %0d marker reported as a drop", link));
            end
          end
        end

        if (sent.item.kind == ITEM_HIT) begin
          case (result.outcome)
            CLASS_PLACED: count_placed++;
            CLASS_STALE: count_stale++;
            CLASS_MASKED: count_masked++;
            CLASS_TRUNCATED: count_truncated++;
            CLASS_PRERUN: count_prerun++;
            default: ;
          endcase
          link_outcome[link][int'(class_to_drop(result.outcome))]++;
          if (result.outcome != CLASS_PLACED) begin
            check(
                found_mon, $sformatf(
                "link %0d hit at %0d: no %s event", link, sent.item.tick_time, result.outcome.name()
                ));
          end else begin
            check(!found_mon, $sformatf("link %0d placed hit reported as a drop", link));
          end
        end else begin
          count_markers++;
        end

        if (result.outcome == CLASS_PLACED) begin
          expected_pa_t expected;
          expected.kind = (sent.item.kind == ITEM_MARKER) ? RTR_MARKER : RTR_HIT;
          expected.slot = result.slot;
          expected.tick = tick_t'(result.tick);
          expected.payload = sent.item.payload;
          expected_pa[link].push_back(expected);
        end
      end
    end

    for (int mon = 0; mon < 2; mon++) begin
      if (rtr_mon_valid[mon] && !mon_used[mon]) begin
        fail($sformatf("drop event for link %0d with no matching item", rtr_mon_event[mon].link));
      end
    end
  endtask

  // Close the model's oldest slice when the router applies a close. The token then waits in the
  // router's output buffer until page assembly takes it, while the items behind it are already
  // classified against the new window.
  task automatic apply_router_close();
    model_slice_t oldest;
    if (!u_router.close_apply) return;
    check(close_order.size() != 0, "close applied that was never requested");
    check(model.open_slices.size() != 0, "close applied with no open slice");
    if (close_order.size() != 0 && model.open_slices.size() != 0) begin
      slot_t requested = close_order.pop_front();
      oldest = model.close_oldest();
      check(oldest.slot == requested, $sformatf(
            "close applied to slot %0d, requested %0d", oldest.slot, requested));
      applied_closes.push_back(requested);
    end
  endtask

  // Page assembly model, run on every item the router hands over

  task automatic accept_router_items();
    // Page assembly decides an item in the cycle after it was accepted, against the pages
    // offered in that cycle
    decide_page_assembly();

    if (!pa_rtr_ready) return;

    if (rtr_pa_valid[0] && rtr_pa_item[0].kind == RTR_CLOSE) begin
      slot_t slot = rtr_pa_item[0].slot;
      check(!rtr_pa_valid[1], "close token shares the cycle with an item");
      check(applied_closes.size() != 0, "close token that never left the outcome stage");
      if (applied_closes.size() != 0) begin
        slot_t applied = applied_closes.pop_front();
        check(applied == slot, $sformatf("close token for slot %0d, expected %0d", slot, applied));
      end
      accepted_pa.push_back(rtr_pa_item[0]);
      return;
    end

    for (int lane = 0; lane < 2; lane++) begin
      if (rtr_pa_valid[lane]) begin
        int link = int'(rtr_pa_item[lane].link);
        rtr_item_t item = rtr_pa_item[lane];
        expected_pa_t expected;

        check(item.kind != RTR_CLOSE, "close token on lane 1");
        if (expected_pa[link].size() == 0) begin
          fail($sformatf("link %0d item reached page assembly unexpectedly", link));
          continue;
        end
        expected = expected_pa[link].pop_front();
        check(
            item.kind == expected.kind && item.slot == expected.slot &&
              item.tick == expected.tick && item.payload == expected.payload,
            $sformatf(
            "link %0d item %s slot %0d tick %0d, expected %s slot %0d tick %0d",
            link,
            item.kind.name(),
            item.slot,
            item.tick,
            expected.kind.name(),
            expected.slot,
            expected.tick
            ));
        accepted_pa.push_back(item);
      end
    end
  endtask
  // Slice table model

  function automatic win_open_t next_open();
    win_open_t open;
    open.slot = slot_t'(next_slice_id % NumSlots);
    open.slice_id = slice_id_t'(next_slice_id);
    open.start = TimeW'(next_start);
    open.ticks = slice_ticks_t'(slice_ticks);
    open.link_mask = next_mask;
    open.truncated = next_truncated;
    return open;
  endfunction

  function automatic bit watermark_passed();
    longint unsigned oldest_end;
    if (table_open.size() == 0) return 0;
    oldest_end = table_open[0].start + table_open[0].ticks;
    for (int link = 0; link < NumLinks; link++) begin
      if (link != SlowLink && (!wm_seen[link] || wm_last[link] < oldest_end)) return 0;
    end
    return 1;
  endfunction

  task automatic window_handshakes();
    if (st_rtr_open_valid && rtr_st_open_ready) begin
      model_slice_t slice;
      table_slice_t entry;
      slice.slice_id = next_slice_id;
      slice.slot = st_rtr_open.slot;
      slice.start = st_rtr_open.start;
      slice.ticks = st_rtr_open.ticks;
      slice.link_mask = st_rtr_open.link_mask;
      slice.truncated = st_rtr_open.truncated;
      model.open(slice);
      entry.slice_id = next_slice_id;
      entry.slot = st_rtr_open.slot;
      entry.start = st_rtr_open.start;
      entry.ticks = st_rtr_open.ticks;
      table_open.push_back(entry);
      slot_busy[st_rtr_open.slot] = 1;
      if (far_credit) begin
        if (far_opens_left == 0) far_credit = 0;
        far_opens_left--;
      end
      next_slice_id++;
      next_start = st_rtr_open.start + st_rtr_open.ticks;
      prepare_next_slice();
      model.next_mask = next_mask;
      cmd_active = 0;
      cooldown = CooldownCycles;
      quiet_until = cycle + QuietCycles;
    end
    if (st_rtr_close_valid && rtr_st_close_ready) begin
      table_slice_t oldest = table_open.pop_front();
      if (record_closes) close_cycles.push_back(cycle);
      check(oldest.slot == st_rtr_close_slot, "close of a slice that is not the oldest");
      close_order.push_back(st_rtr_close_slot);
      cmd_active = 0;
      cooldown = CooldownCycles;
      quiet_until = cycle + QuietCycles;
    end
  endtask

  // An unresolved item of a link in the next mask lies at or after the given time
  function automatic bit item_at_or_after(longint unsigned limit);
    for (int link = 0; link < NumLinks; link++) begin
      if (!next_mask[link]) continue;
      foreach (sent_queue[link][index]) begin
        if (sent_queue[link][index].item.tick_time >= limit) return 1;
      end
    end
    return 0;
  endfunction

  function automatic longint unsigned newest_end();
    if (table_open.size() == 0) return next_start;
    return table_open[$].start + table_open[$].ticks;
  endfunction

  task automatic window_decide();
    if (rtr_st_beyond) beyond_seen++;
    stopped_cycles = st_rtr_running ? 0 : stopped_cycles + 1;
    if (stopped_cycles > 3) check(!rtr_st_beyond, "beyond raised while no run is running");
    if (stopped_cycles > 3) check(!rtr_st_far, "far slide raised while no run is running");

    // A far request of the present view needs an item FarSlices lengths beyond the window. The
    // masks here change only with a new set, which the router sees, so the rule is checked and
    // the request kept as a credit only while they are fixed.
    // The slice table drops a far credit while the router's close gate stands
    if (!st_rtr_running || drop_waiting_on || random_masks || rtr_st_depth_hold) far_credit = 0;
    if (rtr_st_depth_hold) gate_cycles++;
    if (rtr_st_far && rtr_st_beyond_tag == st_rtr_window_tag && st_rtr_running &&
        !random_masks && !st_rtr_open_valid && table_open.size() != 0) begin
      far_seen++;
      check(item_at_or_after(view_end + FarSlices * slice_ticks),
            "far slide raised with no item that far beyond the window");
      if (!drop_waiting_on && !rtr_st_depth_hold) begin
        far_credit = 1;
        far_opens_left = FarSlices;
      end
    end
    if (cooldown > 0) begin
      cooldown--;
      return;
    end
    if (cmd_active) return;

    if (manual_cmds.size() != 0 && manual_cmds[0].delay != 0) begin
      manual_cmds[0].delay--;
    end else if (manual_cmds.size() != 0) begin
      cmd_current = manual_cmds.pop_front();
      if (!cmd_current.is_close) cmd_current.open = next_open();
      cmd_active = 1;
    end else if (st_rtr_running) begin
      if (auto_depth_close && rtr_st_beyond && rtr_st_beyond_tag == st_rtr_window_tag &&
          table_open.size() == window_depth) begin
        cmd_current.is_close = 1;
        cmd_active = 1;
      end else if (auto_depth_close && far_credit && table_open.size() == window_depth) begin
        check(item_at_or_after(newest_end()), "depth close on a far credit with no item beyond");
        far_closes++;
        cmd_current.is_close = 1;
        cmd_active = 1;
      end else if (auto_watermark_close && watermark_passed()) begin
        cmd_current.is_close = 1;
        cmd_active = 1;
      end else if (auto_open && table_open.size() < window_depth &&
                   !slot_busy[next_slice_id%NumSlots]) begin
        cmd_current.is_close = 0;
        cmd_current.open = next_open();
        cmd_active = 1;
      end
    end
  endtask

  // Traffic

  task automatic generate_traffic();
    if (!traffic_on) return;
    for (int link = 0; link < NumLinks; link++) begin
      longint unsigned link_time;
      if (cycle < next_frame_cycle[link]) continue;
      link_time = now_tick() - skew[link];
      if (link_time < last_time[link]) link_time = last_time[link];

      // Space frames by one word per tick on average, so each link offers 1/15 item per cycle
      if ($urandom_range(99) < marker_percent) begin
        push_item(link, ITEM_MARKER, link_time, '0);
        next_frame_cycle[link] = cycle + CyclesPerTick;
      end else begin
        int hits = $urandom_range(HitsPerPage, 1);
        longint unsigned frame_time = link_time - $urandom_range(3);
        if (frame_time < last_time[link]) frame_time = last_time[link];
        for (int hit = 0; hit < hits; hit++) begin
          push_hit(link, frame_time);
          frame_time += $urandom_range(1);
        end
        next_frame_cycle[link] = cycle + hits * CyclesPerTick - 2 + $urandom_range(4);
      end
    end
  endtask

  // Main clocked process. Every check reads the values before the edge, and every drive is
  // a nonblocking assignment.

  always @(posedge clk) begin
    if (rst_n) begin
      // Match every cycle that reports dropped waiting hits with one report of the latest, in
      // the cycle after it or, for granted hits, in the cycle before it
      cycle_drop_seen = 0;
      check_pending();
      check_router_outputs();
      apply_router_close();
      if (drop_report_early) begin
        check(cycle_drop_seen, "drop report with no dropped hit a cycle before or after it");
        if (cycle_drop_seen) begin
          drop_reports_checked++;
          check(drop_early_time == cycle_drop_latest, $sformatf(
                "drop report time %0d, expected %0d", drop_early_time, cycle_drop_latest));
        end
        cycle_drop_seen = 0;
      end
      drop_report_early = 0;
      if (drop_report_due) begin
        check(rtr_st_drop_valid, "drop report 0, expected 1");
        if (rtr_st_drop_valid) begin
          drop_reports_checked++;
          check(rtr_st_drop_time == TimeW'(drop_report_time), $sformatf(
                "drop report time %0d, expected %0d", rtr_st_drop_time, drop_report_time));
        end
      end else if (rtr_st_drop_valid) begin
        drop_report_early = 1;
        drop_early_time   = rtr_st_drop_time;
      end
      drop_report_due  = cycle_drop_seen;
      drop_report_time = cycle_drop_latest;
      if (rtr_st_drop_valid) begin
        drop_reports++;
        if (rtr_st_drop_time > drop_latest) drop_latest = rtr_st_drop_time;
      end
      if (rtr_st_drop_busy) drop_busy_cycles++;
      accept_router_items();
      take_pages();
      check_pa_outcomes();
      take_reports();
      if (pa_bm_wr_valid && bm_pa_wr_ready) begin
        if (pa_bm_wr.kind == WR_FLUSH) slot_busy[pa_bm_wr.slot] = 0;
        sink_write();
      end

      for (int link = 0; link < NumLinks; link++) begin
        if (rx_rtr_valid[link] && rtr_rx_ready[link]) begin
          sent_item_t sent;
          sent.item = source_queue[link].pop_front();
          sent.sent_cycle = cycle;
          sent_queue[link].push_back(sent);
          items_sent++;
        end
      end

      window_handshakes();
      window_decide();
      generate_traffic();
      if (source_backlog() > max_backlog) max_backlog = source_backlog();

      // Refill the ready queue
      if (!starve) begin
        for (int index = 0; index < 2; index++) begin
          if (ready_queue.size() < ReadyDepth && page_pool.size() != 0) begin
            ready_queue.push_back(page_t'(page_pool.pop_front()));
          end
        end
      end
    end else begin
      pending_expected = '0;
      pending_idle = '0;
      pending_queued = '0;
    end

    cycle <= cycle + 1;

    for (int link = 0; link < NumLinks; link++) begin
      rx_rtr_valid[link] <= rst_n && source_queue[link].size() != 0;
      if (source_queue[link].size() != 0) rx_rtr_item[link] <= source_queue[link][0];
      adm_rtr_crowded[link] <= crowd_links[link] && source_queue[link].size() > 12;
    end

    st_rtr_open_valid <= cmd_active && !cmd_current.is_close;
    st_rtr_open <= cmd_current.open;
    st_rtr_close_valid <= cmd_active && cmd_current.is_close;
    st_rtr_close_slot <= (table_open.size() != 0) ? table_open[0].slot : '0;
    // Flip link 20 in the next mask every cycle while asked, which keeps every head stale
    if (mask_flicker) next_mask[20] = !next_mask[20];

    // Move the window tag with every open taken and every new next mask, as the slice table does
    if (next_mask != st_rtr_next_mask || (st_rtr_open_valid && rtr_st_open_ready)) begin
      window_tag++;
    end
    st_rtr_next_mask <= next_mask;
    st_rtr_window_tag <= window_tag;
    view_end <= newest_end();

    bm_pa_page_valid[0] <= !starve && ready_queue.size() >= 1;
    bm_pa_page_valid[1] <= !starve && !trickle && ready_queue.size() >= 2;
    bm_pa_page[0] <= (ready_queue.size() >= 1) ? ready_queue[0] : '0;
    bm_pa_page[1] <= (ready_queue.size() >= 2) ? ready_queue[1] : '0;
    bm_pa_wr_ready <= $urandom_range(99) < write_ready_percent;
  end

  // Sequences

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_idle(int limit);
    int waited = 0;
    while (waited < limit) begin
      bit busy = 0;
      for (int link = 0; link < NumLinks; link++) begin
        if (source_queue[link].size() != 0 || sent_queue[link].size() != 0 ||
            expected_pa[link].size() != 0 || expected_pa_mon[link].size() != 0) begin
          busy = 1;
        end
      end
      if (accepted_pa.size() != 0) busy = 1;
      if (!busy && manual_cmds.size() == 0 && !cmd_active) break;
      @(negedge clk);
      waited++;
    end
    check(waited < limit, "pipeline did not drain");
  endtask

  task automatic start_run(longint unsigned start_time, int unsigned ticks, int unsigned depth);
    slice_ticks  = ticks;
    window_depth = depth;
    next_start   = start_time;
    prepare_next_slice();
    model.next_mask = next_mask;
    model.start_run(start_time);
    st_rtr_run_start_time = TimeW'(start_time);
    st_rtr_started = 1'b1;
    st_rtr_running = 1'b1;
    tick_origin = start_time - cycle / CyclesPerTick;
    wait_cycles(2);
  endtask

  task automatic open_slice(int unsigned delay = 0);
    window_cmd_t command;
    command.is_close = 0;
    command.delay = delay;
    manual_cmds.push_back(command);
  endtask

  task automatic close_oldest();
    window_cmd_t command;
    command.is_close = 1;
    command.delay = 0;
    manual_cmds.push_back(command);
  endtask

  task automatic wait_commands();
    int waited = 0;
    while ((manual_cmds.size() != 0 || cmd_active) && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 1000, "window command not accepted");
  endtask

  task automatic stop_run(bit drain_first = 1);
    if (drain_first) wait_idle(20000);
    auto_open = 0;
    auto_depth_close = 0;
    auto_watermark_close = 0;
    st_rtr_running = 1'b0;
    model.stop_run();
    wait_cycles(4);
    while (table_open.size() != 0) begin
      close_oldest();
      wait_commands();
    end
    wait_idle(20000);
    begin
      int waited = 0;
      while (flush_order.size() != 0 && waited < 20000) begin
        @(negedge clk);
        waited++;
      end
      check(flush_order.size() == 0, "flush did not arrive");
    end
    wait_cycles(10);
  endtask

  task automatic expect_single(int link, drop_e outcome, string name);
    int before_count = link_outcome[link][int'(outcome)];
    wait_idle(5000);
    check(link_outcome[link][int'(outcome)] == before_count + 1, $sformatf(
          "%s: link %0d outcome %s count %0d, expected %0d",
          name,
          link,
          outcome.name(),
          link_outcome[link][int'(outcome)],
          before_count + 1
          ));
  endtask

  // Hits before any run, and before the run start time
  task automatic test_prerun();
    $display("[%0d] prerun: hits before any run and before the start time", cycle);
    for (int link = 0; link < NumLinks; link++) push_hit(link, 500 + link);
    wait_idle(5000);
    start_run(100_000, 64, 4);
    for (int index = 0; index < 4; index++) open_slice();
    wait_commands();
    for (int link = 0; link < NumLinks; link += 3) push_hit(link, 99_990);
    push_item(2, ITEM_MARKER, 99_995, '0);
    wait_idle(5000);
    check(count_prerun == NumLinks + 8, $sformatf(
          "prerun count %0d, expected %0d", count_prerun, NumLinks + 8));
    stop_run();
  endtask

  // Items sent again into an older open slice after a lock loss
  task automatic test_replay();
    longint unsigned base;
    int stale_before;
    $display("[%0d] CT-3: items behind the link's newest slice are stale", cycle);
    base = 300_000;
    start_run(base, 64, 4);
    for (int index = 0; index < 4; index++) open_slice();
    wait_commands();
    stale_before = link_outcome[3][int'(DROP_STALE)];
    push_hit(3, base + 130);
    forget_time(3);
    push_hit(3, base + 10);
    push_item(3, ITEM_MARKER, base + 70, '0);
    push_hit(3, base + 127);
    push_hit(3, base + 128);
    push_hit(3, base + 200);
    forget_time(3);
    push_hit(3, base + 150);
    push_hit(4, base + 10);
    wait_idle(5000);
    check(link_outcome[3][int'(DROP_STALE)] == stale_before + 3, $sformatf(
          "replay: link 3 stale count %0d, expected %0d",
          link_outcome[3][int'(DROP_STALE)],
          stale_before + 3
          ));
    stop_run();
  endtask

  // Late hit 3 ticks before the base with slices of two lengths in the window
  task automatic test_late_hit();
    longint unsigned base;
    $display("[%0d] DR-6: late hit 3 ticks before the base after a length change", cycle);
    start_run(200_000, 512, 8);
    open_slice();
    open_slice();
    wait_commands();
    slice_ticks = 256;
    open_slice();
    open_slice();
    wait_commands();
    base = 200_000 + 1024;
    push_hit(4, base - 600);
    push_hit(4, base - 3);
    push_hit(5, base - 3);
    push_hit(6, base + 255);
    wait_idle(5000);
    close_oldest();
    close_oldest();
    wait_commands();
    wait_idle(5000);
    push_hit(7, base - 3);
    expect_single(7, DROP_STALE, "late hit");
    push_hit(8, base - 1);
    expect_single(8, DROP_STALE, "hit one tick early");
    push_hit(9, base);
    expect_single(9, DROP_NONE, "hit at the base");
    push_hit(9, base + 256 + 255);
    expect_single(9, DROP_NONE, "hit at the last tick");

    // While stopping, the open slices still take hits and the window end is stale
    st_rtr_running = 1'b0;
    model.stop_run();
    wait_cycles(4);
    push_hit(10, base + 512);
    expect_single(10, DROP_STALE, "hit at the window end while stopping");
    push_hit(11, base + 511);
    expect_single(11, DROP_NONE, "hit at the last tick while stopping");
    stop_run();
  endtask

  // Hit at base + 65,536 with depth 16 and 4,096-tick slices
  task automatic test_far_hit();
    longint unsigned base = 1_000_000;
    int placed_before;
    $display("[%0d] DR-6: hit at base + 65536 waits, then lands after the slide", cycle);
    start_run(base, 4096, 16);
    for (int index = 0; index < 16; index++) open_slice();
    wait_commands();
    push_hit(10, base + 65_535);
    expect_single(10, DROP_NONE, "last tick of the window");

    beyond_seen   = 0;
    placed_before = link_outcome[11][int'(DROP_NONE)];
    push_hit(11, base + 65_536);
    wait_cycles(200);
    check(sent_queue[11].size() == 1 && link_outcome[11][int'(DROP_NONE)] == placed_before,
          "far hit did not wait at the arbiter");
    check(beyond_seen > 0, "far hit did not raise beyond");
    check(table_open.size() == 16, "window moved without a request");

    // Slide the window as the slice table would
    auto_depth_close = 1;
    auto_open = 1;
    wait_idle(5000);
    auto_depth_close = 0;
    auto_open = 0;
    check(link_outcome[11][int'(DROP_NONE)] == placed_before + 1, "far hit was not placed");
    check(table_open.size() == 16 && table_open[15].start == base + 65_536,
          "window did not slide by one slice");
    stop_run();
  endtask

  // Hits beyond the window keep their link pending in the head register and the receiver until
  // the window reaches them and the last is granted
  task automatic test_pending();
    longint unsigned base = 1_500_000;
    int placed_before;
    $display("[%0d] pending: waiting hits keep their link pending until granted", cycle);
    start_run(base, 64, 4);
    for (int index = 0; index < 4; index++) open_slice();
    wait_commands();
    forget_time(12);
    placed_before = link_outcome[12][int'(DROP_NONE)];
    push_hit(12, base + 6 * 64 + 3);
    wait_cycles(300);
    check(sent_queue[12].size() == 1 && source_queue[12].size() == 0,
          "waiting hit did not stay in the head register");
    check(pending_cycles[12] >= 295, "waiting hit in the head did not keep its link pending");
    push_hit(12, base + 6 * 64 + 4);
    push_hit(12, base + 6 * 64 + 5);
    wait_cycles(50);
    check(sent_queue[12].size() == 1 && source_queue[12].size() == 2,
          "waiting hits did not stay in the head and the receiver");
    check(pending_cycles[12] >= 345, "waiting hits did not keep their link pending");

    auto_depth_close = 1;
    auto_open = 1;
    wait_idle(5000);
    auto_depth_close = 0;
    auto_open = 0;
    check(link_outcome[12][int'(DROP_NONE)] == placed_before + 3, "waiting hits were not placed");
    check(!rtr_wm_pending[12], "link still pending after its hits were granted");
    stop_run();
  endtask

  // A hit far beyond the window, reached by depth closes that far requests stand for
  task automatic test_catch_up();
    longint unsigned base = 2_000_000;
    int placed_before;
    int far_closes_before;
    $display("[%0d] catch-up: hit 40 slices beyond a full window of 8", cycle);
    start_run(base, 64, 8);
    for (int index = 0; index < 8; index++) open_slice();
    wait_commands();
    far_closes_before = far_closes;
    forget_time(7);
    placed_before = link_outcome[7][int'(DROP_NONE)];
    push_hit(7, base + 48 * 64 + 5);
    auto_depth_close = 1;
    auto_open = 1;
    wait_idle(20000);
    auto_depth_close = 0;
    auto_open = 0;
    check(link_outcome[7][int'(DROP_NONE)] == placed_before + 1, "far hit was not placed");
    check(far_closes > far_closes_before, "no depth close on a far request");
    $display("[%0d] catch-up: %0d far requests, %0d depth closes on them", cycle, far_seen,
             far_closes - far_closes_before);
    stop_run();
  endtask

  // Closes back to back with no head to grant. The router takes each close in the cycle its
  // predecessor's token leaves the outcome stage.
  task automatic test_close_pace();
    longint unsigned base = 2_500_000;
    int widest;
    $display("[%0d] close pace: four closes back to back with no item waiting", cycle);
    start_run(base, 64, 8);
    for (int index = 0; index < 8; index++) open_slice();
    wait_commands();
    wait_cycles(30);
    close_cycles.delete();
    record_closes = 1;
    for (int index = 0; index < 4; index++) close_oldest();
    wait_commands();
    record_closes = 0;
    widest = 0;
    for (int index = 1; index < close_cycles.size(); index++) begin
      if (int'(close_cycles[index] - close_cycles[index-1]) > widest) begin
        widest = int'(close_cycles[index] - close_cycles[index-1]);
      end
    end
    $display("[%0d] close pace: %0d closes, at most %0d cycles apart", cycle, close_cycles.size(),
             widest);
    check(close_cycles.size() == 4, "close pace: not every close was taken");
    check(widest <= 4, $sformatf("close pace: closes %0d cycles apart, expected at most 4", widest));
    wait_idle(2000);
    stop_run();
  endtask

  // Closes requested back to back while a head lies inside the window but stays stale, because
  // the next mask changes every cycle. The router must still space the closes.
  task automatic test_close_spacing_stale();
    longint unsigned base = 2_700_000;
    int narrowest;
    int placed_before;
    $display("[%0d] close spacing: a stale head inside the window keeps closes apart", cycle);
    start_run(base, 64, 8);
    for (int index = 0; index < 8; index++) open_slice();
    wait_commands();
    placed_before = link_outcome[3][int'(DROP_NONE)];
    mask_flicker = 1;
    wait_cycles(4);
    forget_time(3);
    push_hit(3, base + 7 * 64 + 10);
    wait_cycles(20);
    check(sent_queue[3].size() == 1 && link_outcome[3][int'(DROP_NONE)] == placed_before,
          "close spacing: the stale head was granted");
    close_cycles.delete();
    record_closes = 1;
    for (int index = 0; index < 3; index++) close_oldest();
    wait_commands();
    record_closes = 0;
    mask_flicker = 0;
    wait_cycles(2);
    next_mask[20] = 1'b1;
    narrowest = 1000;
    for (int index = 1; index < close_cycles.size(); index++) begin
      if (int'(close_cycles[index] - close_cycles[index-1]) < narrowest) begin
        narrowest = int'(close_cycles[index] - close_cycles[index-1]);
      end
    end
    $display("[%0d] close spacing: %0d closes, at least %0d cycles apart", cycle,
             close_cycles.size(), narrowest);
    check(close_cycles.size() == 3, "close spacing: not every close was taken");
    check(narrowest >= 22, $sformatf(
          "close spacing: closes %0d cycles apart with a head inside the window", narrowest));
    expect_single(3, DROP_NONE, "stale head after the closes");
    stop_run();
  endtask

  // A head far beyond the window lifts the spacing even while another link's heads can be
  // placed, so a long catch-up is not slowed to one close per 22 cycles
  task automatic test_close_spacing_far();
    longint unsigned base = 2_900_000;
    int widest;
    int closes;
    $display("[%0d] close spacing: a head far beyond the window lifts it", cycle);
    start_run(base, 64, 8);
    for (int index = 0; index < 8; index++) open_slice();
    wait_commands();
    forget_time(3);
    forget_time(7);
    for (int index = 0; index < 300; index++) push_hit(3, base + 7 * 64 + index / 8);
    push_hit(7, base + 40 * 64 + 5);
    wait_cycles(10);
    close_cycles.delete();
    record_closes = 1;
    auto_depth_close = 1;
    auto_open = 1;
    wait_cycles(120);
    record_closes = 0;
    closes = close_cycles.size();
    widest = 0;
    for (int index = 1; index < closes; index++) begin
      if (int'(close_cycles[index] - close_cycles[index-1]) > widest) begin
        widest = int'(close_cycles[index] - close_cycles[index-1]);
      end
    end
    $display("[%0d] close spacing: %0d closes in 120 cycles, at most %0d apart, link 3 backlog %0d",
             cycle, closes, widest, sent_queue[3].size() + source_queue[3].size());
    check(source_queue[3].size() + sent_queue[3].size() != 0,
          "close spacing: link 3 ran out of heads too early");
    check(closes >= 8 && widest < 22, $sformatf(
          "close spacing: %0d closes at most %0d cycles apart with a head far beyond", closes,
          widest));
    wait_idle(20000);
    auto_depth_close = 0;
    auto_open = 0;
    stop_run();
  endtask

  // In the drop state closes are spaced by 64 cycles that can grant, even with a head far beyond
  // the window, so the drops between closes serve every waiting link
  task automatic test_close_spacing_drop();
    longint unsigned base = 3_100_000;
    int narrowest;
    int closes;
    int truncated_before;
    $display("[%0d] close spacing: the drop state keeps closes 64 cycles apart", cycle);
    start_run(base, 64, 8);
    for (int index = 0; index < 8; index++) open_slice();
    wait_commands();
    forget_time(3);
    truncated_before = link_outcome[3][int'(DROP_TRUNCATED)];
    for (int index = 0; index < 400; index++) push_hit(3, base + 40 * 64 + index / 8);
    wait_cycles(10);
    drop_waiting_on = 1;
    @(negedge clk);
    st_rtr_drop_waiting = 1'b1;
    close_cycles.delete();
    record_closes = 1;
    auto_depth_close = 1;
    auto_open = 1;
    wait_cycles(600);
    record_closes = 0;
    auto_depth_close = 0;
    auto_open = 0;
    closes = close_cycles.size();
    narrowest = 1000;
    for (int index = 1; index < closes; index++) begin
      if (int'(close_cycles[index] - close_cycles[index-1]) < narrowest) begin
        narrowest = int'(close_cycles[index] - close_cycles[index-1]);
      end
    end
    $display("[%0d] close spacing: %0d closes in 600 cycles of drops, at least %0d apart, %0d dropped",
             cycle, closes, narrowest,
             link_outcome[3][int'(DROP_TRUNCATED)] - truncated_before);
    check(link_outcome[3][int'(DROP_TRUNCATED)] > truncated_before,
          "close spacing: no waiting hit dropped");
    check(closes >= 4 && narrowest >= 64, $sformatf(
          "close spacing: %0d closes at least %0d cycles apart in the drop state", closes,
          narrowest));
    wait_idle(20000);
    st_rtr_drop_waiting = 1'b0;
    wait_cycles(4);
    drop_waiting_on = 0;
    stop_run();
  endtask

  // End a close gate case: let the router drain, stop the automatic closes and opens, and count
  // link 0's stale and placed hits since the case began
  task automatic end_gate_case(int stale_before, int placed_before, output int stale_after,
                               output int placed_after);
    wait_idle(20000);
    auto_depth_close = 0;
    auto_open = 0;
    crowd_links = '0;
    stale_after  = link_outcome[0][int'(DROP_STALE)] - stale_before;
    placed_after = link_outcome[0][int'(DROP_NONE)] - placed_before;
  endtask

  // A crowded link's head in the three oldest open slices holds window-depth closes back, so
  // another link far ahead does not close the slices of the hits still in its receiver
  task automatic test_close_gate();
    longint unsigned base = 13_000_000;
    longint unsigned late_start;
    int stale_before;
    int placed_before;
    int far_before;
    int closes_crowded;
    int stale_after;
    int placed_after;
    int raised;
    int waited;
    $display("[%0d] close gate: a crowded link's head keeps depth closes back", cycle);
    start_run(base, 16, 8);
    for (int index = 0; index < 8; index++) open_slice();
    wait_commands();
    forget_time(0);
    forget_time(2);
    forget_time(5);

    // A crowded link whose head lies past the three oldest slices leaves the gate open
    crowd_links = 24'h00_0005;
    late_start = table_open[6].start;
    for (int index = 0; index < 30; index++) push_hit(2, late_start + index / 2);
    raised = 0;
    waited = 0;
    while (source_queue[2].size() > 12 && waited < 2000) begin
      @(negedge clk);
      if (rtr_st_depth_hold) raised++;
      waited++;
    end
    check(raised == 0, $sformatf(
          "close gate: raised in %0d cycles for a head past the oldest slices", raised));
    wait_idle(2000);

    // Link 0 fills its receiver with hits of the two oldest slices
    stale_before  = link_outcome[0][int'(DROP_STALE)];
    placed_before = link_outcome[0][int'(DROP_NONE)];
    for (int index = 0; index < 64; index++) push_hit(0, base + index / 2);
    wait_cycles(8);
    check(rtr_st_depth_hold, "close gate: not raised for a crowded link in the oldest slices");

    // Link 5 asks for far slides while link 0 drains
    far_before = far_seen;
    push_hit(5, base + 40 * 16 + 3);
    close_cycles.delete();
    record_closes = 1;
    auto_depth_close = 1;
    auto_open = 1;
    waited = 0;
    while (source_queue[0].size() > 12 && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    record_closes = 0;
    closes_crowded = close_cycles.size();
    end_gate_case(stale_before, placed_before, stale_after, placed_after);
    $display("[%0d] close gate: %0d closes while link 0 was crowded, %0d of its hits placed, %0d stale, %0d gate cycles",
             cycle, closes_crowded, placed_after, stale_after, gate_cycles);
    check(closes_crowded == 0, $sformatf(
          "close gate: %0d closes taken while the crowded link's head was in the oldest slices",
          closes_crowded));
    check(stale_after <= 13, $sformatf(
          "close gate: %0d hits of the crowded link stale, at most 13 expected", stale_after));
    check(placed_after + stale_after == 64, "close gate: a hit of link 0 was lost");
    check(far_seen > far_before, "close gate: no far request after the gate opened");
    check(table_open.size() == 8 && table_open[7].start == base + 40 * 16,
          "close gate: the window did not reach the far hit");
    stop_run();
  endtask

  // With one open slice, a crowded link's hits a few slices ahead and another link's item beyond
  // them. The slice of the crowded hits must not close by window depth as soon as it opens, on a
  // far credit or on a slide request, before the crowded link has drained.
  task automatic gate_one_slice(longint unsigned base, int unsigned ahead, int unsigned crowded,
                                string name);
    longint unsigned crowded_start = base + crowded * 16;
    longint unsigned ahead_start = base + ahead * 16;
    int stale_before;
    int placed_before;
    int closes_crowded;
    int closes_before;
    int stale_after;
    int placed_after;
    int waited;
    $display("[%0d] %s: one open slice, a crowded link's hits %0d slices ahead, another link's item %0d ahead",
             cycle, name, crowded, ahead);
    start_run(base, 16, 1);
    open_slice();
    wait_commands();

    // Fill link 0's receiver with hits of one slice ahead of the window
    crowd_links   = 24'h00_0001;
    stale_before  = link_outcome[0][int'(DROP_STALE)];
    placed_before = link_outcome[0][int'(DROP_NONE)];
    for (int index = 0; index < 64; index++) push_hit(0, crowded_start + index / 4);
    wait_cycles(8);

    // Link 5 asks for the window to move past that slice
    push_hit(5, ahead_start + 3);
    closes_crowded = 0;
    closes_before = 0;
    auto_depth_close = 1;
    auto_open = 1;
    waited = 0;
    while (source_queue[0].size() > 12 && waited < 5000) begin
      @(negedge clk);
      if (st_rtr_close_valid && rtr_st_close_ready && table_open.size() != 0) begin
        if (table_open[0].start == crowded_start) closes_crowded++;
        else closes_before++;
      end
      waited++;
    end
    check(waited < 5000, $sformatf("%s: link 0 did not drain", name));
    end_gate_case(stale_before, placed_before, stale_after, placed_after);
    $display("[%0d] %s: %0d closes of the crowded slice while link 0 was crowded, %0d before it, %0d of its hits placed, %0d stale",
             cycle, name, closes_crowded, closes_before, placed_after, stale_after);
    check(closes_before == int'(crowded), $sformatf(
          "%s: %0d closes before the crowded slice, expected %0d", name, closes_before, crowded));
    check(closes_crowded == 0, $sformatf(
          "%s: %0d closes of the crowded slice while its link was crowded", name, closes_crowded));
    check(stale_after <= 13, $sformatf(
          "%s: %0d hits of the crowded link stale, at most 13 expected", name, stale_after));
    check(placed_after + stale_after == 64, $sformatf("%s: a hit of link 0 was lost", name));
    check(table_open.size() == 1 && table_open[0].start == ahead_start, $sformatf(
          "%s: the window did not reach link 5's item", name));
    stop_run();
  endtask

  task automatic test_close_gate_one_slice();
    gate_one_slice(14_000_000, 40, 6, "close gate, one slice, far item");
    gate_one_slice(15_000_000, 2, 1, "close gate, one slice, near item");
  endtask

  // Consecutive hits of one link straddling a close a few cycles apart
  task automatic test_straddle();
    longint unsigned base = 3_000_000;
    $display("[%0d] DR-2: hits of one link straddling a close", cycle);
    start_run(base, 64, 4);
    for (int index = 0; index < 4; index++) open_slice();
    wait_commands();
    for (int gap = -4; gap <= 8; gap++) begin
      longint unsigned oldest_end = table_open[0].start + table_open[0].ticks;
      int stale_before = link_outcome[12][int'(DROP_STALE)];
      int placed_before = link_outcome[12][int'(DROP_NONE)];

      push_hit(12, oldest_end - 1);
      wait_idle(2000);
      if (gap < 0) begin
        push_hit(12, oldest_end);
        push_hit(12, oldest_end + 1);
        wait_cycles(-gap);
        close_oldest();
      end else begin
        close_oldest();
        wait_cycles(gap);
        push_hit(12, oldest_end);
        push_hit(12, oldest_end + 1);
      end
      wait_commands();
      open_slice();
      wait_commands();
      wait_idle(5000);
      check(link_outcome[12][int'(DROP_STALE)] == stale_before, $sformatf(
            "straddle gap %0d: stale hit", gap));
      check(link_outcome[12][int'(DROP_NONE)] == placed_before + 3, $sformatf(
            "straddle gap %0d: %0d hits placed, expected 3",
            gap,
            link_outcome[12][int'(DROP_NONE)] - placed_before
            ));
    end

    // A marker for a later slice finalizes the chain without a close
    begin
      slot_t chain_slot = table_open[1].slot;
      push_hit(14, table_open[1].start + 1);
      wait_idle(2000);
      push_item(14, ITEM_MARKER, table_open[2].start, '0);
      wait_idle(2000);
      wait_cycles(20);
      check(chain_written[chain_slot][14], "marker for a later slice did not finalize the chain");
    end

    // Opens that meet the close while its token is in flight
    for (int gap = 0; gap < 10; gap++) begin
      close_oldest();
      open_slice(gap);
      for (int link = 15; link < 19; link++) begin
        push_hit(link, table_open[table_open.size()-1].start + 3);
      end
      wait_commands();
      wait_idle(5000);
    end

    // Both hits and the close leave from the same cycle onwards
    for (int gap = 0; gap < 6; gap++) begin
      longint unsigned oldest_end = table_open[0].start + table_open[0].ticks;
      push_hit(13, oldest_end - 2);
      push_hit(13, oldest_end - 1);
      push_hit(13, oldest_end);
      wait_cycles(gap);
      close_oldest();
      wait_commands();
      open_slice();
      wait_commands();
      wait_idle(5000);
    end
    stop_run();
  endtask

  // A masked link far ahead must not slide the window
  task automatic test_masked_fast_link();
    longint unsigned base = 5_000_000;
    link_mask_t mask = '1;
    int masked_before;
    $display("[%0d] masked fast link: far ahead, outside every mask", cycle);
    mask[23] = 1'b0;
    start_run(base, 128, 4);
    next_mask = mask;
    model.next_mask = mask;
    for (int index = 0; index < 4; index++) begin
      open_slice();
      wait_commands();
      next_mask = mask;
      model.next_mask = mask;
    end
    wait_cycles(10);
    beyond_seen   = 0;
    masked_before = link_outcome[23][int'(DROP_MASKED)];
    for (int index = 0; index < 20; index++) push_hit(23, base + 100_000 + index);
    push_item(23, ITEM_MARKER, base + 100_030, '0);
    push_hit(0, base + 5);
    wait_idle(5000);
    check(beyond_seen == 0, "masked link raised beyond");
    check(link_outcome[23][int'(DROP_MASKED)] == masked_before + 20, $sformatf(
          "masked link: %0d masked drops, expected 20",
          link_outcome[23][int'(DROP_MASKED)] - masked_before
          ));
    check(table_open.size() == 4, "masked link moved the window");

    // A link in an open slice but not in the next mask, as after a commit removed it, waits and
    // asks for a slide
    next_mask = mask;
    next_mask[21] = 1'b0;
    model.next_mask = next_mask;
    wait_cycles(4);
    beyond_seen = 0;
    push_hit(21, base + 100_000);
    wait_cycles(100);
    check(beyond_seen > 0, "link in an open slice but outside the next mask did not raise beyond");
    check(sent_queue[21].size() == 1, "link in an open slice did not wait");

    // A link in the next mask waits too, and the request stands
    beyond_seen = 0;
    push_hit(22, base + 100_000);
    wait_cycles(100);
    check(beyond_seen > 0, "beyond dropped with links 21 and 22 waiting");
    check(sent_queue[22].size() == 1, "link in the next mask did not wait");
    stop_run(0);
    check(link_outcome[21][int'(DROP_STALE)] >= 1, "waiting hit not stale after the stop");
    check(link_outcome[22][int'(DROP_STALE)] >= 1, "waiting hit not stale after the stop");
  endtask

  // A new run that starts before the end of the last one
  task automatic test_restart_earlier();
    longint unsigned base = 4_000_000;
    $display("[%0d] restart: a run that starts before the previous window end", cycle);
    start_run(base, 64, 4);
    push_hit(19, base + 10);
    wait_cycles(100);
    check(sent_queue[19].size() == 1, "hit after the start time did not wait for the first slice");
    open_slice();
    wait_commands();
    expect_single(19, DROP_NONE, "first hit of a restarted run");
    stop_run();
  endtask

  // Truncation when the ready queue is empty, cleared when the slot comes round again
  task automatic test_truncation();
    longint unsigned base = 7_000_000;
    int truncated_before = count_pa_truncated;
    $display("[%0d] truncation: empty ready queue, then the slot is reused", cycle);
    start_run(base, 16, 4);
    for (int index = 0; index < 4; index++) open_slice();
    wait_commands();
    starve = 1;
    wait_cycles(4);
    push_hit(0, base + 1);
    push_hit(1, base + 2);
    wait_idle(2000);
    starve = 0;
    wait_cycles(4);
    push_hit(2, base + 3);
    push_hit(3, base + 17);
    push_hit(0, base + 18);
    wait_idle(2000);
    check(count_pa_truncated == truncated_before + 3, $sformatf(
          "%0d hits truncated, expected 3", count_pa_truncated - truncated_before));

    // Walk the window round all 32 slots
    auto_open = 1;
    for (int index = 0; index < NumSlots; index++) begin
      close_oldest();
      wait_commands();
      wait_cycles(2);
    end
    wait_cycles(50);
    push_hit(4, table_open[0].start + 1);
    push_hit(5, table_open[1].start + 1);
    wait_idle(2000);
    check(count_pa_truncated == truncated_before + 3, "truncation outlived its slice");

    // Every link finalizes at once behind a slow write path
    auto_open = 0;
    write_ready_percent = 5;
    for (int link = 0; link < NumLinks; link++) push_hit(link, table_open[1].start + 2);
    wait_idle(5000);
    for (int link = 0; link < NumLinks; link++) push_hit(link, table_open[2].start + 2);
    wait_idle(20000);
    for (int link = 0; link < NumLinks; link++) push_hit(link, table_open[2].start + 3);
    wait_idle(20000);
    close_oldest();
    close_oldest();
    wait_commands();
    wait_idle(20000);
    write_ready_percent = 100;
    stop_run();
  endtask

  // Hits waiting beyond the window are dropped as truncated while the slice table asks
  task automatic test_drop_waiting();
    longint unsigned base = 9_000_000;
    longint unsigned far;
    int truncated_before[3];
    int placed_before;
    $display("[%0d] waiting hits dropped while the next slot is busy", cycle);
    start_run(base, 64, 4);
    for (int index = 0; index < 4; index++) open_slice();
    wait_commands();
    far = base + 4 * 64;
    for (int link = 0; link < 3; link++) begin
      truncated_before[link] = link_outcome[12+link][int'(DROP_TRUNCATED)];
    end
    placed_before = link_outcome[15][int'(DROP_NONE)];
    drop_reports = 0;
    drop_busy_cycles = 0;
    drop_latest = 0;

    // Let three hits wait beyond the window
    push_hit(12, far + 5);
    push_hit(13, far + 70);
    push_hit(14, far + 3);
    wait_cycles(100);
    check(sent_queue[12].size() == 1 && sent_queue[13].size() == 1 && sent_queue[14].size() == 1,
          "beyond hits did not wait");
    check(drop_reports == 0 && drop_busy_cycles == 0, "drop reported with no request");

    // Drop them, and place a hit inside the window meanwhile
    drop_waiting_on = 1;
    @(negedge clk);
    st_rtr_drop_waiting = 1'b1;
    push_hit(15, base + 100);
    wait_idle(2000);
    st_rtr_drop_waiting = 1'b0;
    wait_cycles(4);
    drop_waiting_on = 0;
    for (int link = 0; link < 3; link++) begin
      check(link_outcome[12+link][int'(DROP_TRUNCATED)] == truncated_before[link] + 1,
            $sformatf("waiting hit of link %0d not dropped as truncated", 12 + link));
    end
    check(link_outcome[15][int'(DROP_NONE)] == placed_before + 1,
          "hit inside the window not placed during drops");
    check(drop_reports >= 1 && drop_reports <= 3, $sformatf(
          "%0d drop reports for 3 hits", drop_reports));
    check(drop_latest == far + 70, $sformatf(
          "latest dropped time %0d, expected %0d", drop_latest, far + 70));
    check(drop_busy_cycles >= 3, "drop busy not raised while the hits were in flight");
    check(!rtr_st_drop_busy, "drop busy still raised");

    // With the request gone a beyond hit waits again
    push_hit(16, far + 9);
    wait_cycles(100);
    check(sent_queue[16].size() == 1, "beyond hit did not wait after the drops");
    auto_depth_close = 1;
    auto_open = 1;
    wait_idle(5000);
    auto_depth_close = 0;
    auto_open = 0;
    stop_run();
  endtask

  // Links the specification counts as waiting: in the next mask or an open slice's mask (no
  // commit is armed here), with the oldest item beyond the window, and after an overflow until an
  // item arrives behind an empty receiver
  function automatic link_mask_t model_waiting(link_mask_t lagging);
    return lagging & (next_mask | model.union_mask());
  endfunction

  task automatic expect_waiting(link_mask_t expected, string name);
    wait_cycles(WaitSettleCycles);
    check(rtr_adm_waiting == expected, $sformatf(
          "%s: waiting links %06h, expected %06h", name, rtr_adm_waiting, expected));
  endtask

  // Check the flag of one link in every cycle of a stretch
  task automatic keep_waiting(int link, bit expected, int cycles, string name);
    int wrong = 0;
    repeat (cycles) begin
      @(negedge clk);
      if (rtr_adm_waiting[link] != expected) wrong++;
    end
    check(wrong == 0, $sformatf(
          "%s: link %0d waiting flag differs from %0d in %0d of %0d cycles",
          name,
          link,
          expected,
          wrong,
          cycles
          ));
  endtask

  task automatic pulse_overflow(int link);
    @(negedge clk);
    rx_rtr_overflow[link] = 1'b1;
    @(negedge clk);
    rx_rtr_overflow[link] = 1'b0;
  endtask

  task automatic test_waiting_flags();
    longint unsigned base = 11_000_000;
    longint unsigned far;
    link_mask_t lagging;
    int placed_before;
    $display("[%0d] waiting links: beyond heads, overflow memory, silent links", cycle);
    start_run(base, 64, 4);
    for (int index = 0; index < 4; index++) open_slice();
    wait_commands();
    far = base + 4 * 64;
    expect_waiting('0, "silent links");

    // A head beyond the window waits, one inside is placed
    push_hit(12, far + 5);
    push_hit(13, base + 10);
    lagging = '0;
    lagging[12] = 1'b1;
    expect_waiting(model_waiting(lagging), "head beyond the window");
    check(sent_queue[12].size() == 1, "beyond hit did not wait");
    keep_waiting(12, 1'b1, 40, "head beyond the window");

    // A link outside the next mask waits at the arbiter, and is counted while an open slice has it
    next_mask[20]   = 1'b0;
    model.next_mask = next_mask;
    push_hit(20, far + 7);
    lagging[20] = 1'b1;
    expect_waiting(model_waiting(lagging), "head beyond the window outside the next mask");
    check(sent_queue[20].size() == 1, "beyond hit outside the next mask did not wait");

    // A marker beyond the window waits like a hit
    push_item(21, ITEM_MARKER, far + 2, '0);
    lagging[21] = 1'b1;
    expect_waiting(model_waiting(lagging), "marker beyond the window");

    // Slide the window over them, and every wait ends
    next_mask = '1;
    model.next_mask = next_mask;
    close_oldest();
    open_slice();
    wait_commands();
    wait_idle(2000);
    expect_waiting('0, "heads inside the window after a slide");

    // An overflow while waiting keeps the wait through the items already received
    far = table_open[table_open.size()-1].start + 64;
    placed_before = link_outcome[14][int'(DROP_NONE)];
    push_hit(14, far + 3);
    expect_waiting(24'h00_4000, "second head beyond the window");
    pulse_overflow(14);
    push_hit(14, far + 4);
    close_oldest();
    open_slice();
    wait_commands();
    wait_idle(2000);
    check(link_outcome[14][int'(DROP_NONE)] == placed_before + 2, $sformatf(
          "link 14 placed %0d hits, expected 2", link_outcome[14][int'(DROP_NONE)] - placed_before
          ));
    keep_waiting(14, 1'b1, 40, "overflowed link with its items placed");

    // The receiver has run empty, so the next item inside the window ends the wait
    push_hit(14, far + 20);
    expect_waiting('0, "item after the receiver ran empty");

    // An overflow of a link that is not waiting starts no wait
    pulse_overflow(15);
    push_hit(15, far + 30);
    push_hit(15, far + 31);
    wait_idle(2000);
    keep_waiting(15, 1'b0, 40, "overflow of a link inside the window");

    // A wait ends with the run
    push_hit(16, far + 64 + 5);
    expect_waiting(24'h01_0000, "head beyond the window before the stop");
    stop_run(0);
    expect_waiting('0, "after the stop");
  endtask

  // Waiting heads dropped at the arbiter while page assembly holds the pipeline
  task automatic test_direct_drop();
    longint unsigned base = 12_000_000;
    longint unsigned far;
    longint unsigned latest;
    int truncated_before[3];
    int placed_before;
    int stalls_broken;
    int checked_before;
    $display("[%0d] waiting heads dropped at the arbiter behind a stalled pipeline", cycle);
    start_run(base, 64, 4);
    for (int index = 0; index < 4; index++) open_slice();
    wait_commands();
    far = base + 4 * 64;

    // Close the write path and fill page assembly's queue with full pages
    write_ready_percent = 0;
    for (int link = 0; link < 18; link++) begin
      for (int hit = 0; hit < 20; hit++) push_hit(link, base + 64 + hit);
    end
    begin
      int waited = 0;
      int low_run = 0;
      while (low_run < 30 && waited < 5000) begin
        @(negedge clk);
        waited++;
        low_run = pa_rtr_ready ? 0 : low_run + 1;
      end
      check(low_run == 30, "page assembly did not hold the pipeline");
    end

    // Heads beyond the window wait with no drop request
    for (int link = 0; link < 3; link++) begin
      truncated_before[link] = link_outcome[20+link][int'(DROP_TRUNCATED)];
    end
    placed_before = link_outcome[19][int'(DROP_NONE)];
    push_hit(19, base + 100);
    push_hit(20, far + 9);
    push_hit(21, far + 40);
    push_hit(22, far + 1);
    push_item(23, ITEM_MARKER, far + 50, '0);
    latest = far + 40;
    wait_cycles(60);
    for (int link = 19; link < 24; link++) begin
      check(sent_queue[link].size() == 1, $sformatf(
            "link %0d head left before the drop request", link));
    end

    // Raise the request while the pipeline stays held
    drop_reports = 0;
    drop_latest = 0;
    checked_before = drop_reports_checked;
    stalls_broken = 0;
    drop_waiting_on = 1;
    @(negedge clk);
    st_rtr_drop_waiting = 1'b1;
    repeat (100) begin
      @(negedge clk);
      if (pa_rtr_ready) stalls_broken++;
    end
    check(stalls_broken == 0, "pipeline moved during the direct drops");
    for (int link = 0; link < 3; link++) begin
      check(link_outcome[20+link][int'(DROP_TRUNCATED)] == truncated_before[link] + 1, $sformatf(
            "waiting head of link %0d not dropped as truncated", 20 + link));
    end
    for (int link = 20; link < 24; link++) begin
      check(sent_queue[link].size() == 0, $sformatf("waiting head of link %0d still held", link));
    end
    check(sent_queue[19].size() == 1 && link_outcome[19][int'(DROP_NONE)] == placed_before,
          "head inside the window left the arbiter while the pipeline was held");
    check(drop_reports >= 1 && drop_reports <= 3, $sformatf(
          "%0d drop reports for 3 hits", drop_reports));
    check(drop_reports_checked - checked_before == drop_reports, "a drop report was not checked");
    check(drop_latest == latest, $sformatf(
          "latest dropped time %0d, expected %0d", drop_latest, latest));

    // Open the write path, and the held head is placed
    st_rtr_drop_waiting = 1'b0;
    wait_cycles(4);
    drop_waiting_on = 0;
    write_ready_percent = 100;
    wait_idle(5000);
    check(link_outcome[19][int'(DROP_NONE)] == placed_before + 1,
          "head inside the window not placed after the stall");
    stop_run();
  endtask

  // Random traffic at 1.6 items per cycle with every stress in turn
  task automatic test_random_traffic();
    longint unsigned start_cycle;
    longint unsigned start_sent;
    longint unsigned start_generated;
    real rate_offered;
    real rate_taken;
    $display("[%0d] random traffic: 24 links at 1.6 items per cycle", cycle);
    for (int link = 0; link < NumLinks; link++) begin
      skew[link] = (link == 0) ? 0 : longint'($urandom_range(300));
    end
    skew[SlowLink] = 900;
    random_masks   = 1;
    start_run(10_000_000, 64, 8);
    for (int link = 0; link < NumLinks; link++) last_time[link] = 10_000_000 + 8;
    auto_open = 1;
    auto_depth_close = 1;
    auto_watermark_close = 1;
    marker_percent = 5;
    for (int link = 0; link < NumLinks; link++)
      next_frame_cycle[link] = cycle + $urandom_range(200);
    traffic_on = 1;
    write_ready_percent = 100;
    max_backlog = 0;

    wait_cycles(3000);
    start_cycle = cycle;
    start_sent = items_sent;
    start_generated = items_generated;
    wait_cycles(12000);
    rate_offered = real'(items_generated - start_generated) / real'(cycle - start_cycle);
    rate_taken   = real'(items_sent - start_sent) / real'(cycle - start_cycle);
    $display("[%0d] offered %0.3f items per cycle, taken %0.3f, largest backlog %0d", cycle,
             rate_offered, rate_taken, max_backlog);
    check(rate_offered > 1.5, "offered load below 1.5 items per cycle");
    check(rate_taken > rate_offered - 0.03, "router did not keep up with the offered load");
    check(max_backlog <= RxFifoDepth, $sformatf(
          "source backlog %0d exceeds the receiver FIFO", max_backlog));

    $display("[%0d] random traffic: write path at 40 percent", cycle);
    write_ready_percent = 40;
    wait_cycles(6000);

    $display("[%0d] random traffic: ready queue empty", cycle);
    write_ready_percent = 90;
    starve = 1;
    wait_cycles(1500);
    starve = 0;
    wait_cycles(3000);

    $display("[%0d] random traffic: one page offered at a time", cycle);
    trickle = 1;
    wait_cycles(1500);
    trickle = 0;
    wait_cycles(1000);

    $display("[%0d] random traffic: write path at 15 percent", cycle);
    write_ready_percent = 15;
    wait_cycles(3000);
    write_ready_percent = 100;
    wait_cycles(3000);

    traffic_on   = 0;
    random_masks = 0;
    stop_run();
  endtask

  // Items after the stop
  task automatic test_after_stop();
    $display("[%0d] after stop: beyond and empty window are stale", cycle);
    for (int link = 0; link < 4; link++) push_hit(link, 20_000_000 + link);
    push_item(5, ITEM_MARKER, 20_000_000, '0);
    wait_idle(5000);
  endtask

  // Drop everything in flight, as the neighbors of both units do on a core reset
  function automatic void reset_environment();
    model = new();
    manual_cmds.delete();
    cmd_active = 0;
    cooldown   = 0;
    table_open.delete();
    close_order.delete();
    applied_closes.delete();
    flush_order.delete();
    accepted_pa.delete();
    auto_open = 0;
    auto_depth_close = 0;
    auto_watermark_close = 0;
    traffic_on = 0;
    random_masks = 0;
    crowd_links = '0;
    drop_report_due = 0;
    drop_report_early = 0;
    starve = 0;
    trickle = 0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      slot_busy[slot] = 0;
      pa_trunc[slot] = 0;
      trunc_reported[slot] = 0;
      expect_trunc_report[slot].delete();
      slot_pages[slot].delete();
      for (int link = 0; link < NumLinks; link++) begin
        expected_words[slot][link].delete();
        chain_pending[slot][link]  = 0;
        chain_written[slot][link]  = 0;
        chain_reported[slot][link] = 0;
      end
    end
    for (int link = 0; link < NumLinks; link++) begin
      source_queue[link].delete();
      sent_queue[link].delete();
      expected_pa[link].delete();
      expected_pa_mon[link].delete();
      pa_active[link] = 0;
      wm_seen[link]   = 0;
    end
    ready_queue.delete();
    page_pool.delete();
    for (int page = 0; page < PoolPages; page++) begin
      staged[page]  = 0;
      written[page] = 0;
      page_pool.push_back(page);
    end
    page_pool.shuffle();
  endfunction

  // Check that nothing is offered or accepted while in reset and in the cycle after
  task automatic check_quiet(string phase);
    check(rtr_rx_ready == '0 && !rtr_st_open_ready && !rtr_st_close_ready && !pa_rtr_ready,
          $sformatf("%s: a port is ready", phase));
    check(rtr_pa_valid == '0 && !pa_bm_wr_valid && pa_bm_page_take == '0 && !rtr_st_beyond,
          $sformatf("%s: a request is valid", phase));
    check(
        rtr_wm_valid == '0 && rtr_wm_pending == '0 && rtr_mon_valid == '0 && pa_mon_valid == '0 &&
          !pa_st_chain_valid && !pa_st_trunc_valid,
        $sformatf("%s: a report is valid", phase));
  endtask

  // Core reset in the middle of random traffic, then a new run
  task automatic test_reset_mid_traffic();
    $display("[%0d] reset: core reset under traffic, then a new run", cycle);
    random_masks = 1;
    start_run(30_000_000, 64, 8);
    for (int link = 0; link < NumLinks; link++) last_time[link] = 30_000_000 + 8;
    auto_open = 1;
    auto_depth_close = 1;
    auto_watermark_close = 1;
    traffic_on = 1;
    write_ready_percent = 60;
    wait_cycles(4000);

    rst_n = 1'b0;
    st_rtr_started = 1'b0;
    st_rtr_running = 1'b0;
    reset_environment();
    repeat (5) begin
      @(negedge clk);
      check_quiet("in reset");
    end

    // The flops have not yet seen a clock edge out of reset, so these are the values that the
    // first edge after release samples
    rst_n = 1'b1;
    check_quiet("first cycle after reset");
    wait_cycles(4);

    random_masks = 1;
    start_run(40_000_000, 64, 8);
    for (int link = 0; link < NumLinks; link++) last_time[link] = 40_000_000 + 8;
    auto_open = 1;
    auto_depth_close = 1;
    auto_watermark_close = 1;
    traffic_on = 1;
    write_ready_percent = 80;
    wait_cycles(5000);
    traffic_on   = 0;
    random_masks = 0;
    stop_run();
  endtask

  `include "bw_tb_reset.svh"

  initial begin
    if (!$value$plusargs("TEST_NAME=%s", test_name)) test_name = "tb_router";
    model = new();
    cycle = 0;
    errors = 0;
    checks = 0;
    quiet_until = 0;
    cmd_active = 0;
    cooldown = 0;
    stopped_cycles = 0;
    record_closes = 0;
    mask_flicker = 0;
    far_credit = 0;
    far_opens_left = 0;
    far_seen = 0;
    far_closes = 0;
    view_end = 0;
    next_slice_id = 0;
    auto_open = 0;
    auto_depth_close = 0;
    auto_watermark_close = 0;
    random_masks = 0;
    traffic_on = 0;
    starve = 0;
    trickle = 0;
    write_ready_percent = 70;
    st_rtr_started = 1'b0;
    st_rtr_running = 1'b0;
    st_rtr_run_start_time = '0;
    rx_rtr_valid = '0;
    rx_rtr_item = '0;
    st_rtr_open_valid = 1'b0;
    st_rtr_open = '0;
    st_rtr_close_valid = 1'b0;
    st_rtr_close_slot = '0;
    st_rtr_next_mask = '0;
    st_rtr_drop_waiting = 1'b0;
    drop_waiting_on = 0;
    drop_report_due = 0;
    drop_report_early = 0;
    drop_reports_checked = 0;
    rx_rtr_overflow = '0;
    crowd_links = '0;
    adm_rtr_crowded = '0;
    gate_cycles = 0;
    pending_expected = '0;
    pending_idle = '0;
    pending_queued = '0;
    window_tag = '0;
    st_rtr_window_tag = '0;
    bm_pa_page_valid = '0;
    bm_pa_page = '0;
    bm_pa_wr_ready = 1'b0;
    for (int link = 0; link < NumLinks; link++) begin
      last_time[link] = 0;
      wm_seen[link]   = 0;
      pending_cycles[link] = 0;
      for (int outcome = 0; outcome < 5; outcome++) link_outcome[link][outcome] = 0;
    end
    for (int page = 0; page < PoolPages; page++) page_pool.push_back(page);
    page_pool.shuffle();

    start_reset();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(5);

    test_prerun();
    test_late_hit();
    test_replay();
    test_far_hit();
    test_pending();
    test_straddle();
    test_masked_fast_link();
    test_restart_earlier();
    test_truncation();
    test_drop_waiting();
    test_waiting_flags();
    test_direct_drop();
    test_random_traffic();
    test_after_stop();
    test_reset_mid_traffic();
    test_catch_up();
    test_close_pace();
    test_close_spacing_stale();
    test_close_spacing_far();
    test_close_spacing_drop();
    test_close_gate();
    test_close_gate_one_slice();

    wait_cycles(20);
    check(page_pool.size() + ready_queue.size() == PoolPages, $sformatf(
          "%0d pages not returned", PoolPages - page_pool.size() - ready_queue.size()));
    $display("hits: %0d placed, %0d stale, %0d masked, %0d truncated, %0d pre-run", count_placed,
             count_stale, count_masked, count_truncated, count_prerun);
    $display("page assembly: %0d truncated, %0d chains, %0d writes, %0d closes, %0d markers",
             count_pa_truncated, chains_seen, writes_seen, count_closes, count_markers);
    check(count_pa_truncated > 0, "ready-queue starvation truncated nothing");
    check(count_stale > 0 && count_masked > 0 && count_truncated > 0, "a drop reason never hit");
    errors += int'(bw_sva_pkg::failures);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $fatal(1, "TEST FAILED: %s", test_name);
    end
    $finish;
  end

endmodule
